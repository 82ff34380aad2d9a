"""One ingress crossing from a message port's clock to clk, as the packer should see it.

Every event carries its time in picoseconds, and the caller feeds them in time order. Port and
core events are the values of one clock cycle, sampled just before the rising edge that ends it.
"""

from collections import deque
from dataclasses import dataclass, field

# Beats the crossing holds before tready falls: the FIFO's eight and the port register's one
# (Independent message-port clocks, The ingress crossing)
FIFO_DEPTH = 9
ABORT_KEEP = 0xFFFFFFFE
PARITY_GROUP_BITS = 16
BEAT_BITS = 256

# A core reset closes a port from this edge of its clock after the reset edge
CLOSING_EDGE = 5
# A session end closes a port from this edge of its clock after the core edge that takes it
SESSION_EDGE = 5
# The grant that ends a flush passes two synchronizer stages, so the port stays closed through
# this edge of its clock after the core edge at which the flush bit falls
GRANT_EDGES = 2

# How long a change takes to cross at most, in cycles of the receiving clock with one more
# cycle of the sending clock. The port is sure to run this late after a flush (G crosses, and
# the port side runs from the second cycle it sees it), and to see a read or a session this late.
RUN_SETTLE_PORT_CYCLES = 6
READ_SETTLE_PORT_CYCLES = 4
SESSION_SETTLE_PORT_CYCLES = 5
CORE_SLACK_CYCLES = 2


def beat_parity(data: int) -> int:
    """Even parity of every 16-bit group of a beat, group 0 in bit 0."""
    parity = 0
    for group in range(BEAT_BITS // PARITY_GROUP_BITS):
        chunk = (data >> (group * PARITY_GROUP_BITS)) & ((1 << PARITY_GROUP_BITS) - 1)
        parity |= (bin(chunk).count("1") & 1) << group
    return parity


@dataclass(frozen=True)
class Beat:
    data: int
    keep: int
    last: bool

    def __str__(self):
        return f"data {self.data:#x} keep {self.keep:#010x} last {int(self.last)}"


ABORT_BEAT = Beat(0, ABORT_KEEP, True)


class CrossingError(AssertionError):
    """The crossing broke one of its rules. The message names the rule and the time."""


class FifoDepthError(CrossingError):
    """The port took more beats than the FIFO holds. It is raised by ``finish()``, after every
    other check of the run, so a run that breaks only this rule still checks the rest."""


@dataclass
class _Item:
    beat: Beat | None  # None for a marker that the core side drops
    taken_ps: int


@dataclass
class _Epoch:
    """Beats the packer must get between two flushes."""

    queue: deque = field(default_factory=deque)
    # The last item put in had no TLAST, so a marker here becomes the abort beat
    open: bool = False


@dataclass
class Stats:
    taken: int = 0
    delivered: int = 0
    aborts: int = 0
    markers_dropped: int = 0
    drained: int = 0
    lost_at_port: int = 0
    lost_in_flush: int = 0
    flushes: int = 0
    port_resets: int = 0
    ordinary_checks: int = 0
    fifo_full_seen: int = 0


class IngressModel:
    """Predicts the packer-side stream of one ingress crossing and checks its bounds.

    A flush phase runs from the reset edge (the first core edge that samples the unit reset
    low) until ``flush_done``, which the caller reports as the core edge at which the flush bit
    was first sampled low. ``CrossingError`` is raised at the first broken rule.
    """

    def __init__(self, name="s_axis", depth=FIFO_DEPTH, log=None):
        self.name = name
        self.depth = depth
        self.log = log
        self.stats = Stats()
        self.errors = []
        self.depth_errors = []

        # Core side
        self.phase = "power_on"
        self.epoch = _Epoch()
        self.core_edge_ps = None
        self.core_period_ps = None
        self.core_reset_low = False
        self.previous_core_reset_low = False
        self.reset_edge_ps = None
        self.flush_done_ps = None
        self.session = False
        self.session_high_ps = None
        self.session_low_ps = None
        self.deliveries = deque()

        # Port side
        self.port_edge_ps = None
        self.port_period_ps = None
        self.edges_since_reset_edge = 0
        self.edges_since_flush_done = 0
        self.edges_since_session_low = 0
        self.recent_port_edges = deque(maxlen=8)
        self.port_reset_low = False
        self.source_open = False
        self.marker_due = False
        self.draining = False

    # Reporting

    def _fail(self, time_ps, rule):
        message = f"{self.name} at {time_ps} ps: {rule}"
        self.errors.append(message)
        raise CrossingError(message)

    def _note(self, text):
        if self.log is not None:
            self.log(f"{self.name}: {text}")

    # Core side events

    def core_edge(self, time_ps, reset_low, session, pending, delivered: Beat | None = None):
        """One core cycle: the unit reset, session level, flush bit and the beat the packer
        took, sampled before the edge at `time_ps`."""
        if self.core_edge_ps is not None:
            self.core_period_ps = time_ps - self.core_edge_ps
        previous_edge_ps = self.core_edge_ps
        self.core_edge_ps = time_ps

        # Session seen by the port
        if session and not self.session:
            self.session_high_ps = time_ps
            self.session_low_ps = None
        elif not session and (self.session or self.session_low_ps is None):
            self.session_low_ps = time_ps
            self.edges_since_session_low = 0
            self.session_high_ps = None
        self.session = session

        if self.previous_core_reset_low and not pending:
            self._fail(time_ps, "flush bit low in the cycle after a reset edge")

        if reset_low:
            if delivered is not None:
                self._fail(time_ps, "beat handed over while the unit reset is low")
            # A flush bit sampled low at this edge ended the flush before the reset starts the
            # next one
            if self.phase == "flushing" and not pending and not self.previous_core_reset_low:
                self._flush_done(previous_edge_ps if previous_edge_ps is not None else time_ps)
            if self.phase != "flushing":
                self._reset_edge(time_ps)
            self.previous_core_reset_low = True
            return
        self.previous_core_reset_low = False

        if self.phase == "flushing" and not pending:
            self._flush_done(previous_edge_ps if previous_edge_ps is not None else time_ps)
        elif self.phase == "open" and pending:
            self._fail(time_ps, "flush bit high without a core reset")

        if delivered is not None:
            self._deliver(time_ps, delivered)

    def _reset_edge(self, time_ps):
        lost = [item for item in self.epoch.queue if item.beat is not None]
        self.stats.lost_in_flush += len(lost)
        if lost:
            self._note(f"reset edge at {time_ps} ps loses {len(lost)} beats")
        self.epoch = _Epoch()
        self.deliveries.clear()
        self.phase = "flushing"
        self.reset_edge_ps = time_ps
        self.edges_since_reset_edge = 0
        self.stats.flushes += 1
        # The flush forgets a marker still owed, and one written later finds the core side
        # with no message open
        self.marker_due = False

    def _flush_done(self, time_ps):
        self.phase = "open"
        self.flush_done_ps = time_ps
        # The flush bit is seen one core cycle after it fell, so port edges since then count
        self.edges_since_flush_done = sum(1 for edge in self.recent_port_edges if edge > time_ps)
        self.draining = self.source_open
        self._note(f"flush done at {time_ps} ps, drain {self.draining}")

    def _deliver(self, time_ps, beat):
        if self.phase != "open":
            self._fail(time_ps, f"beat handed over while a flush is pending ({beat})")
        self._skip_markers()
        if not self.epoch.queue:
            self._fail(time_ps, f"beat handed over that the port never took ({beat})")
        wanted = self.epoch.queue.popleft()
        if beat != wanted.beat:
            self._fail(time_ps, f"handed over {beat}, expected {wanted.beat}")
        self._skip_markers()
        self.deliveries.append(time_ps)
        self.stats.delivered += 1
        if beat == ABORT_BEAT:
            self.stats.aborts += 1

    def _skip_markers(self):
        # The core side drops a marker behind a closed message without a handshake. We let it
        # go as soon as it reaches the head, which can only make the FIFO look emptier.
        while self.epoch.queue and self.epoch.queue[0].beat is None:
            self.epoch.queue.popleft()
            self.stats.markers_dropped += 1

    # Port side events

    def port_edge(self, time_ps, reset_low, tready, tvalid=False, beat: Beat | None = None):
        """One port cycle: the port reset, tready, tvalid and the offered beat, sampled before
        the edge at `time_ps`. A transfer happens when tvalid and tready are high with the reset
        high."""
        if self.port_edge_ps is not None:
            self.port_period_ps = time_ps - self.port_edge_ps
        self.port_edge_ps = time_ps
        self.recent_port_edges.append(time_ps)
        if self.reset_edge_ps is not None and time_ps > self.reset_edge_ps:
            self.edges_since_reset_edge += 1
        if self.session_low_ps is not None and time_ps > self.session_low_ps:
            self.edges_since_session_low += 1
        if self.flush_done_ps is not None and time_ps > self.flush_done_ps:
            self.edges_since_flush_done += 1

        if reset_low:
            if tready:
                self._fail(time_ps, "tready high in a cycle of the port reset")
            if not self.port_reset_low:
                self.stats.port_resets += 1
                # The source forgets its message, and the drain owed for it goes too
                if self.source_open:
                    self.marker_due = True
                self.source_open = False
                self.draining = False
            self.port_reset_low = True
            return

        first_after_reset = self.port_reset_low
        self.port_reset_low = False
        marker_now = first_after_reset and self.marker_due
        if marker_now:
            self._marker(time_ps)

        closed = self._closed(time_ps)
        if tready and closed:
            self._fail(time_ps, f"tready high while the port is closed ({closed})")

        taken = tvalid and tready
        if first_after_reset and not marker_now and tvalid:
            ordinary = self._ordinary(time_ps)
            if ordinary and not taken:
                self._fail(time_ps, f"first cycle after the port reset not ordinary ({ordinary})")
        if taken:
            self._take(time_ps, beat)

    def _closed(self, time_ps):
        """Why the port must be closed in this cycle, or an empty string."""
        if self.phase == "power_on":
            return "no flush done since power-on"
        if self.phase == "flushing" and self.edges_since_reset_edge >= CLOSING_EDGE:
            return f"port edge {self.edges_since_reset_edge} after the reset edge, flush pending"
        if self.phase == "open" and self.edges_since_flush_done <= GRANT_EDGES:
            return f"port edge {self.edges_since_flush_done} after the flush bit fell"
        if (self.phase == "open" and not self.draining and self.session_low_ps is not None
                and self.edges_since_session_low >= SESSION_EDGE):
            return f"port edge {self.edges_since_session_low} after the session ended"
        return ""

    def _ordinary(self, time_ps):
        """Why a beat offered now must be taken, or an empty string when it need not be."""
        if self.port_period_ps is None or self.core_period_ps is None:
            return ""
        port = self.port_period_ps
        slack = CORE_SLACK_CYCLES * self.core_period_ps
        if self.phase != "open" or self.draining:
            return ""
        if time_ps - self.flush_done_ps < RUN_SETTLE_PORT_CYCLES * port + slack:
            return ""
        if self.session_high_ps is None:
            return ""
        if time_ps - self.session_high_ps < SESSION_SETTLE_PORT_CYCLES * port + slack:
            return ""
        recent = sum(1 for when in self.deliveries
                     if time_ps - when < READ_SETTLE_PORT_CYCLES * port + slack)
        if len(self.epoch.queue) + recent >= self.depth:
            return ""
        self.stats.ordinary_checks += 1
        return (f"session and flush settled, no marker owed, {len(self.epoch.queue)} beats "
                f"waiting and {recent} read lately")

    def _marker(self, time_ps):
        self.marker_due = False
        if self.phase != "open":
            return
        if self.epoch.open:
            self.epoch.queue.append(_Item(ABORT_BEAT, time_ps))
            self.epoch.open = False
            self._note(f"abort beat after the port reset at {time_ps} ps")
        else:
            self.epoch.queue.append(_Item(None, time_ps))

    def _take(self, time_ps, beat):
        self.stats.taken += 1
        if self.phase == "power_on":
            self._fail(time_ps, "beat taken before the first flush was done")
        if self.phase == "flushing":
            # Taken before the port closed, so it goes with the flush
            self.stats.lost_at_port += 1
        elif self.draining:
            self.stats.drained += 1
            if beat.last:
                self.draining = False
        else:
            self.epoch.queue.append(_Item(beat, time_ps))
            self.epoch.open = not beat.last
            self._skip_markers()
            if len(self.epoch.queue) > self.depth:
                self.depth_errors.append(f"{self.name} at {time_ps} ps: {len(self.epoch.queue)} "
                                         f"beats held, the FIFO has {self.depth} entries")
            if len(self.epoch.queue) == self.depth:
                self.stats.fifo_full_seen += 1
        self.source_open = not beat.last

    # Results

    def finish(self):
        """Raises what was left for the end of the run."""
        if self.depth_errors:
            raise FifoDepthError(f"{self.depth_errors[0]}, {len(self.depth_errors)} times")

    def pending_beats(self):
        """Beats that the packer still has to get, in order."""
        return [item.beat for item in self.epoch.queue if item.beat is not None]

    def flush_pending(self):
        return self.phase != "open"
