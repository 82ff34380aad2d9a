"""A behavioural ingress crossing in plain Python, to run the ingress model without a simulator."""

import random
from collections import deque
from dataclasses import dataclass

from model.port_ingress import ABORT_BEAT, FIFO_DEPTH, Beat, IngressModel

FULL_KEEP = 0xFFFFFFFF


def last_keep(rng):
    return (1 << (4 * rng.randrange(2, 9))) - 1


class Source:
    """An AXI4-Stream source that numbers its messages in the data and forgets one at a reset."""

    def __init__(self, rng, idle=0.2, lengths=(1, 6)):
        self.rng = rng
        self.idle = idle
        self.lengths = lengths
        self.message = 0
        self.beats = deque()
        self.offer = None
        self.open_message = None
        self.taken_beats = []
        self.stopped = False
        self.first_after_reset = False
        self.offer_at_reset_end = True
        self.garbage_in_reset = True

    def queue_message(self, length=None):
        self.message += 1
        length = length or self.rng.randint(*self.lengths)
        for index in range(length):
            last = index == length - 1
            data = (self.message << 32) | (index << 16) | self.rng.getrandbits(16)
            data |= self.rng.getrandbits(64) << 192
            self.beats.append(Beat(data, last_keep(self.rng) if last else FULL_KEEP, last))
        return self.message

    def cycle(self, reset_low):
        """Beat offered in the coming cycle, or None."""
        if reset_low:
            # The source is reset too and forgets the message it had started
            cut = message_of(self.offer) if self.offer is not None else self.open_message
            while self.beats and cut is not None and message_of(self.beats[0]) == cut:
                self.beats.popleft()
            self.offer = None
            self.open_message = None
            self.first_after_reset = True
            if self.garbage_in_reset and self.rng.random() < 0.5:
                return Beat(self.rng.getrandbits(256), FULL_KEEP, False)
            return None
        if self.offer is None:
            wants = self.first_after_reset and self.offer_at_reset_end
            if not self.beats and not self.stopped and (wants or self.rng.random() >= self.idle):
                self.queue_message()
            if self.beats and (wants or self.rng.random() >= self.idle):
                self.offer = self.beats.popleft()
        self.first_after_reset = False
        return self.offer

    def taken(self):
        self.taken_beats.append(self.offer)
        self.open_message = None if self.offer.last else message_of(self.offer)
        self.offer = None

    def taken_of(self, message):
        return [beat for beat in self.taken_beats if message_of(beat) == message]


def message_of(beat):
    return (beat.data >> 32) & 0xFFFF


def index_of(beat):
    return (beat.data >> 16) & 0xFFFF


@dataclass
class Faults:
    """Planted faults, each one the model must catch."""

    no_abort: bool = False
    flush_keeps: bool = False
    late_close: bool = False
    ready_in_reset: bool = False
    no_drain: bool = False
    drain_survives_reset: bool = False
    extra_entry: bool = False
    ignores_session: bool = False
    skips_beat: bool = False
    marker_not_waiting: bool = False


class BehaviouralCrossing:
    """Two clocks, the FIFO and the flush, cycle by cycle.

    A change crosses in two cycles of the receiving clock. The port sees S two port periods
    after the reset edge and so closes by its fourth edge, answers once it has zeroed and the
    core reset has ended, and runs three port periods after the core side ends the flush.
    """

    def __init__(self, seed, port_mhz, core_mhz=80.0, jitter=0.0, faults=None, sink_ready=0.7):
        self.rng = random.Random(seed)
        self.faults = faults or Faults()
        self.port_period = 1e6 / port_mhz
        self.core_period = 1e6 / core_mhz
        self.jitter = jitter
        self.depth = FIFO_DEPTH + (1 if self.faults.extra_entry else 0)
        self.model = IngressModel()
        self.source = Source(random.Random(seed + 1))
        self.sink_rng = random.Random(seed + 2)
        self.sink_ready = sink_ready
        self.delivered = []

        # Stimulus set by the test, changed between calls of run()
        self.core_reset_low = True
        self.port_reset_low = True
        self.session = False
        self.port_clock_running = True
        # Core cycles of a unit reset still to come, counted from the next core cycle
        self.core_reset_pulse = 0
        # A generator advanced at every port edge, before the coming cycle is set up
        self.script = None

        # Shared FIFO, entries (beat or None for a marker, write time)
        self.fifo = deque()
        self.writes = 0
        self.reads = []

        # Core side
        self.core_time = 0.0
        self.pending = True
        self.reset_edges = []
        self.flush_end = None
        self.core_open = False
        self.core_offer = None
        self.core_ready = False
        self.core_reset_cycle = True
        self.session_cycle = False
        self.session_history = []
        self.last_reset_low = 0.0

        # Port side
        self.port_time = self.rng.uniform(0, self.port_period)
        self.zeroed = 0
        self.zero_time = 0.0
        self.answered = 0
        self.answer_time = 0.0
        self.running = False
        self.port_reset_cycle = True
        self.source_open = False
        self.marker_due = False
        self.draining = False
        self.tready = False
        self.port_offer = None

    # Helpers

    def _seen_session(self, time):
        seen = False
        for edge, value in self.session_history:
            if edge <= time - 2 * self.port_period:
                seen = value
        return seen

    def _room(self, time):
        seen_reads = sum(1 for when in self.reads if when <= time - 2 * self.port_period)
        return self.writes - seen_reads < self.depth

    def _step(self, period):
        return period * (1 + self.rng.uniform(-self.jitter, self.jitter))

    # Edges

    def _core_edge(self):
        time = self.core_time
        reset_low = self.core_reset_cycle
        delivered = None
        if self.core_offer is not None and self.core_ready and not reset_low:
            delivered = self.core_offer
        self.model.core_edge(round(time), reset_low, self.session_cycle, self.pending, delivered)
        self.session_history.append((time, self.session_cycle))

        if delivered is not None:
            # The head is the beat or the marker that became the abort beat
            self.delivered.append(delivered)
            self.core_open = not delivered.last
            self.fifo.popleft()
            self.reads.append(time)

        if reset_low:
            if not self.faults.flush_keeps:
                self.fifo.clear()
            # A reset while the port has not answered joins the flush in progress
            if not self.pending or self.answered == len(self.reset_edges):
                self.reset_edges.append(time)
            self.pending = True
            self.flush_end = None
            self.core_open = False
            self.last_reset_low = time
        elif (self.pending and self.reset_edges and self.answered == len(self.reset_edges)
              and time >= self.answer_time + 2 * self.core_period):
            self.pending = False
            self.flush_end = time

        # The coming cycle
        self.core_offer = None
        if not self.pending and not reset_low:
            visible = time - self.core_period
            while self.fifo and self.fifo[0][1] <= visible:
                head = self.fifo[0][0]
                if head is None and self.core_open and not self.faults.no_abort:
                    self.core_offer = ABORT_BEAT
                elif head is None:
                    self.fifo.popleft()
                    self.reads.append(time)
                    continue
                elif self.faults.skips_beat and self.rng.random() < 0.02:
                    self.fifo.popleft()
                    self.reads.append(time)
                    continue
                else:
                    self.core_offer = head
                break
        if self.core_reset_pulse:
            self.core_reset_pulse -= 1
            self.core_reset_cycle = True
        else:
            self.core_reset_cycle = self.core_reset_low
        self.session_cycle = self.session
        self.core_ready = (not self.core_reset_cycle) and self.sink_rng.random() < self.sink_ready
        self.core_time += self._step(self.core_period)

    def _port_zero(self):
        if not self.faults.flush_keeps:
            self.fifo.clear()
            self.writes = 0
            self.reads = []
        self.marker_due = False
        self.running = False

    def _port_edge(self):
        time = self.port_time
        reset_low = self.port_reset_cycle
        offer = self.port_offer
        taken = offer is not None and self.tready and not reset_low
        self.model.port_edge(round(time), reset_low, self.tready, offer is not None, offer)

        if taken:
            self.source.taken()
            if self.draining:
                self.draining = not offer.last
            elif self.running:
                self.fifo.append((offer, time))
                self.writes += 1
            self.source_open = not offer.last
        if reset_low:
            if self.source_open:
                self.marker_due = True
            self.source_open = False
            if not self.faults.drain_survives_reset:
                self.draining = False
        elif self.marker_due and self.running and (self._room(time) or self.faults.marker_not_waiting):
            self.fifo.append((None, time))
            self.writes += 1
            self.marker_due = False

        # Flush on the port side, which holds while the port reset is low
        close_delay = (4 if self.faults.late_close else 2) * self.port_period
        flushes = len(self.reset_edges)
        if not reset_low and flushes and self.answered < flushes:
            if time >= self.reset_edges[-1] + close_delay:
                if self.zeroed < flushes:
                    self._port_zero()
                    self.zeroed = flushes
                    self.zero_time = time
                elif (time >= self.zero_time + self.port_period
                      and time >= self.last_reset_low + 2 * self.port_period + self.core_period):
                    self.answered = flushes
                    self.answer_time = time
        elif (not reset_low and not self.running and not self.pending and self.flush_end is not None
              and time >= self.flush_end + 3 * self.port_period):
            self.running = True
            self.draining = self.source_open and not self.faults.no_drain

        if self.script is not None:
            try:
                next(self.script)
            except StopIteration:
                self.script = None

        # The coming cycle
        self.port_reset_cycle = self.port_reset_low
        self.port_offer = self.source.cycle(self.port_reset_cycle)
        ready = self.running and (not self.port_reset_cycle or self.faults.ready_in_reset)
        if ready and not self.draining:
            ready = not self.marker_due or self.faults.marker_not_waiting
            ready = ready and (self._seen_session(time) or self.faults.ignores_session)
            ready = ready and self._room(time)
        self.tready = ready
        self.port_time += self._step(self.port_period)

    def run(self, nanoseconds):
        end = max(self.core_time, self.port_time) + nanoseconds * 1000
        while min(self.core_time, self.port_time if self.port_clock_running else end) < end:
            if not self.port_clock_running or self.core_time <= self.port_time:
                self._core_edge()
            else:
                self._port_edge()
        if not self.port_clock_running:
            self.port_time = max(self.port_time, self.core_time)

    def run_port_edges(self, count):
        """Runs until `count` more port edges have passed."""
        for _ in range(count):
            while self.core_time <= self.port_time:
                self._core_edge()
            self._port_edge()

    def run_until(self, condition, limit_ns=20000):
        """Runs edge by edge until `condition()` holds after a port edge."""
        end = self.port_time + limit_ns * 1000
        while not condition():
            if self.port_time > end:
                raise TimeoutError("condition not reached")
            self.run_port_edges(1)

    def quiesce(self, nanoseconds=3000):
        """Ends every reset, confirms the session, stops new messages and empties the FIFO."""
        self.core_reset_low = False
        self.port_reset_low = False
        self.session = True
        self.port_clock_running = True
        self.source.stopped = True
        self.sink_ready = 1.0
        self.run(nanoseconds)
        self.model.finish()


def power_on(bench, core_cycles=4, port_cycles=6):
    """The power-on rule: the unit reset and the port reset low, then released."""
    bench.core_reset_low = True
    bench.port_reset_low = True
    bench.run(core_cycles * bench.core_period / 1000)
    bench.core_reset_low = False
    bench.run(port_cycles * bench.port_period / 1000)
    bench.port_reset_low = False
