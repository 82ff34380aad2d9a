"""Top-level tests of the packer's pause time-out (LIMITS.PAUSE_TIMEOUT), one link looped back."""

import os
import sys
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import modelpath  # noqa: E402,F401

from env import REG_LIMITS, Env  # noqa: E402
from model import framing  # noqa: E402
from model.flit import TYPE_PAYLOAD  # noqa: E402

SEED = int(os.environ.get("UM_TOP_SEED", "20261220"))
# LIMITS with ESCALATE 8, LOCK_MISS 4 and CHECK_PASS 4 (the reset values) and no pause time-out
LIMITS_BASE = 0x00000448
# 0 is treated as 1, and 255 is the largest value of the 8-bit field
TIMEOUTS = (0, 1, 2, 16, 100, 255)
BEAT_BYTES = 32
BEAT_DWORDS = 8
LONG_MESSAGE = 512
SHORT_MESSAGE = 64

# A gap of the time-out plus MARGIN between two beats of a message, with another class ready, must
# give a pause. The specification does not say how long the packer takes to use a beat after its
# handshake (ingress latency, waiting for its class's turn behind up to three 64-byte segments,
# waiting for a free half of the flit buffer), so the margin covers that.
MARGIN = 64
# The flit closed early must reach the lanes no later than the time-out plus this after the last
# beat, which covers the unstated ingress and packer latency, the 6 cycles of the Latencies table
# and the wait for a flit slot.
CLOSE_LIMIT = 40
SLOT = 8


@dataclass
class Boundary:
    """A segment of a message closed without ending it (a pause), or the message's end or abort."""

    msg_class: int
    message: int
    offset: int  # dwords of the message sent before the boundary
    kind: str  # "pause", "end" or "abort"
    how: str  # "pause record", "start record" or "position record"
    pad: bool  # a pad record follows, so the flit was closed early
    flit: int  # testbench cycle of the carrying flit's first lane word
    previous: int | None  # first lane word of the flit before it on the lanes
    forced_shape: bool = False  # records are exactly pause and position 57


class SegmentTracker:
    """Monitor policy: follows every new payload flit's segments per class, as the decoding rules
    split them, and notes each pause, end and abort with its offset in the message."""

    def __init__(self):
        self.open_class = None
        self.offset = [0] * 4
        self.message = [0] * 4
        self.boundaries = []
        self.slot = None
        self.flits = 0
        self.pads = 0

    def __call__(self, monitor, info):
        parsed = info["parsed"]
        first = info["cycles"][0] + 1
        previous, self.slot = self.slot, first
        if parsed.flit_type != TYPE_PAYLOAD or parsed.seq != monitor.next_seq:
            return
        self.flits += 1
        records = framing.read_directory(parsed.payload_dwords, parsed.records)
        split = framing.flit_segments(records, self.open_class)
        self.pads += split.pad
        if split.start is not None and self.open_class is not None:
            self._note(self.open_class, "pause", "start record", False, first, previous)
        self.open_class = None
        forced_shape = len(records) == 2 and records[0].code == framing.CODE_PAUSE and records[1].code == 57
        for number, (msg_class, low, high, close) in enumerate(split.segments):
            self.offset[msg_class] += high - low + 1
            if close == "open":
                self.open_class = msg_class
                continue
            pad = split.pad and number == len(split.segments) - 1
            how = "pause record" if close == "pause" else "position record"
            self._note(msg_class, close, how, pad, first, previous, forced_shape and close == "pause")

    def _note(self, msg_class, kind, how, pad, first, previous, forced_shape=False):
        self.boundaries.append(
            Boundary(msg_class, self.message[msg_class], self.offset[msg_class], kind, how, pad, first, previous, forced_shape)
        )
        if kind != "pause":
            self.message[msg_class] += 1
            self.offset[msg_class] = 0

    def of(self, msg_class, message):
        return [b for b in self.boundaries if b.msg_class == msg_class and b.message == message]


class PortWatch:
    """tvalid of the four message inputs at every rising edge, by testbench cycle."""

    def __init__(self, env, side):
        self.env = env
        self.buses = [source.bus for source in side.sources]
        self.valid = bytearray()
        cocotb.start_soon(self._run())

    async def _run(self):
        clock = self.env.dut.clk
        while True:
            await RisingEdge(clock)
            bits = 0
            for index, bus in enumerate(self.buses):
                value = bus.tvalid.value
                if value.is_resolvable and int(value):
                    bits |= 1 << index
            cycle = self.env.cycle
            if len(self.valid) <= cycle:
                self.valid.extend(bytes(cycle + 1 - len(self.valid)))
            self.valid[cycle] = bits

    def others_valid(self, msg_class, first, last):
        """Another class offered a beat in every cycle from `first` to `last`."""
        mask = 0xF & ~(1 << msg_class)
        return all(self.valid[cycle] & mask for cycle in range(first, last + 1)) if first <= last else True


@dataclass
class Sent:
    """One message driven by BeatDriver: its number in the class, its dwords, the gap asked for before each
    beat and the cycle of each beat's handshake."""

    message: int
    dwords: int
    gaps: list
    handshakes: list = field(default_factory=list)

    def gap(self, beat):
        """Cycles between the handshakes of beats `beat - 1` and `beat` (cycles with no beat taken)."""
        return self.handshakes[beat] - self.handshakes[beat - 1] - 1


class BeatDriver:
    """Drives one message input directly, with tvalid low for a chosen number of cycles before each
    beat, so the dry spells are exact. The class's cocotbext-axi source must stay idle meanwhile."""

    def __init__(self, env, side, msg_class):
        self.env = env
        self.side = side
        self.msg_class = msg_class
        self.bus = side.sources[msg_class].bus
        self.count = 0
        self.sent = []

    async def send(self, data, gaps):
        env = self.env
        bus = self.bus
        clock = env.dut.clk
        beats = [data[i : i + BEAT_BYTES] for i in range(0, len(data), BEAT_BYTES)]
        record = Sent(self.count, len(data) // 4, list(gaps))
        self.count += 1
        self.sent.append(record)
        self.side.queued[self.msg_class] += 1
        for index, beat in enumerate(beats):
            wait = gaps[index] if index < len(gaps) else 0
            if wait:
                bus.tvalid.value = 0
                bus.tlast.value = 0
                for _ in range(wait):
                    await RisingEdge(clock)
            bus.tdata.value = int.from_bytes(beat, "little")
            bus.tkeep.value = (1 << len(beat)) - 1
            bus.tlast.value = int(index == len(beats) - 1)
            bus.tvalid.value = 1
            while True:
                await RisingEdge(clock)
                if bus.tready.value:
                    break
            record.handshakes.append(env.cycle)
        bus.tvalid.value = 0
        bus.tlast.value = 0
        self.side.sent[self.msg_class].append(data)
        return record


class ClassFeeder:
    """Keeps the other classes' sources supplied with short messages, so another class is ready."""

    def __init__(self, env, side, classes, size, depth=4):
        self.env = env
        self.side = side
        self.classes = classes
        self.size = size
        self.depth = depth
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        env = self.env
        while self.running:
            for msg_class in self.classes:
                while self.side.sources[msg_class].count() < self.depth:
                    env.send(self.side, msg_class, env.rng.randbytes(self.size))
            await env.cycles(8)


def clamp(values):
    return [max(0, value) for value in values]


def busy_gaps(timeout, index):
    """Gaps before beats 0 to 15 of a 512-byte message: one below the time-out, at it, just above it and
    a margin above it, among runs of back-to-back beats."""
    t, m = timeout, MARGIN
    if index % 2 == 0:
        return clamp([0, 0, t - 1, 0, t + m, 0, 0, t - 1, t - 1, t + m, 0, t, t + 1, t + m, t - 1, 0])
    return clamp([0, t - 1, t + m, t - 1, 0, t, t + m, 0, t - 1, 0, 0, t + m, t - 1, t + 2, 0, t - 1])


class Window:
    """The values of the close latency D that a series of trials leave possible. A trial whose last
    beat before the close was taken in cycle `a`, and whose flit went out in the slot starting at
    `first` after the slot at `previous`, says that a + timeout + D falls in (previous, first]."""

    def __init__(self, unit="trials"):
        self.low = None
        self.high = None
        self.trials = 0
        self.empty = False
        self.unit = unit

    def add(self, low, high):
        self.trials += 1
        self.low = low if self.low is None else max(self.low, low)
        self.high = high if self.high is None else min(self.high, high)
        if self.low > self.high:
            self.empty = True

    def text(self):
        if self.trials == 0:
            return f"no {self.unit}"
        if self.empty:
            return f"no single value fits its {self.trials} {self.unit}"
        exact = "exactly " if self.low == self.high else ""
        value = f"{self.low}" if self.low == self.high else f"{self.low} to {self.high}"
        return f"{exact}{value} cycles ({self.trials} {self.unit})"


class PauseRun:
    """The checks of one run, collected over every time-out value."""

    def __init__(self, env):
        self.env = env
        self.side = env.a
        self.tracker = SegmentTracker()
        env.mon_ab.policies.append(self.tracker)
        self.ports = PortWatch(env, self.side)
        self.driver = BeatDriver(env, self.side, 0)
        self.windows = {"end": {}, "pause": {}}
        self.lines = []

    def fail(self, text):
        self.env.fail(text)

    async def settle(self, timeout):
        """Until every message is delivered and any partial flit has closed."""
        await self.env.drain(limit=60_000)
        await self.env.cycles(timeout + 4 * CLOSE_LIMIT)

    async def align(self, phase):
        """Until the cycle `phase` cycles after a flit slot starts, so trials meet the slots at every phase."""
        env = self.env
        while self.tracker.slot is None or (env.cycle - self.tracker.slot) % SLOT != phase:
            await env.cycles(1)

    def close_window(self, kind, timeout, effective, last_beat, boundary):
        """Checks the close's lower bound and narrows the latency window."""
        took = boundary.flit - last_beat
        if took <= effective:
            self.fail(
                f"PAUSE_TIMEOUT {timeout}: flit closed early with a {boundary.kind} reached the lanes {took} cycles "
                f"after the last beat, before the time-out of {effective} cycles had run"
            )
        window = self.windows[kind].setdefault(timeout, Window())
        # A slot that follows an alignment block starts a cycle late, so such trials are left out
        if boundary.previous is not None and boundary.flit - boundary.previous == SLOT:
            window.add(boundary.previous - last_beat - effective + 1, took - effective)

    # phases

    async def busy(self, timeout, effective):
        """Class 0 sends two 512-byte messages with chosen gaps while classes 1-3 always have data."""
        env = self.env
        feeder = ClassFeeder(env, self.side, (1, 2, 3), SHORT_MESSAGE)
        await env.cycles(64)
        records = []
        for index in range(2):
            records.append(await self.driver.send(env.rng.randbytes(LONG_MESSAGE), busy_gaps(effective, index)))
        feeder.running = False
        await self.settle(effective)

        paused_gaps = []
        kept_gaps = []
        forced = 0
        for record in records:
            boundaries = self.tracker.of(0, record.message)
            pauses = [b for b in boundaries if b.kind == "pause"]
            if not any(b.kind == "end" for b in boundaries):
                self.fail(f"PAUSE_TIMEOUT {timeout}: class 0 message {record.message} never ended on the lanes")
            paused_at = set()
            for boundary in pauses:
                if boundary.forced_shape and record.dwords - boundary.offset == 1:
                    forced += 1
                    continue
                if boundary.offset % BEAT_DWORDS:
                    self.fail(
                        f"PAUSE_TIMEOUT {timeout}: class 0 message {record.message} paused ({boundary.how}) after dword "
                        f"{boundary.offset}, inside beat {boundary.offset // BEAT_DWORDS}, while its source had data"
                    )
                    continue
                beat = boundary.offset // BEAT_DWORDS
                gap = record.gap(beat)
                ready = self.ports.others_valid(0, record.handshakes[beat - 1] + 1, record.handshakes[beat] - 1)
                paused_at.add(beat)
                paused_gaps.append(gap)
                if gap < effective:
                    self.fail(
                        f"PAUSE_TIMEOUT {timeout}: class 0 message {record.message} paused ({boundary.how}) after beat "
                        f"{beat - 1}, but beat {beat} was taken {gap} cycles after it, less than the time-out of "
                        f"{effective}"
                    )
                if boundary.pad and ready:
                    self.fail(
                        f"PAUSE_TIMEOUT {timeout}: class 0 message {record.message} paused with a pad after beat "
                        f"{beat - 1} while classes 1-3 had data"
                    )
            for beat in range(1, len(record.handshakes)):
                gap = record.gap(beat)
                if beat in paused_at:
                    continue
                kept_gaps.append(gap)
                ready = self.ports.others_valid(0, record.handshakes[beat - 1] + 1, record.handshakes[beat] - 1)
                if gap >= effective + MARGIN and ready:
                    self.fail(
                        f"PAUSE_TIMEOUT {timeout}: class 0 message {record.message} was not paused between beats "
                        f"{beat - 1} and {beat}, {gap} cycles apart, while another class offered data throughout"
                    )
        self.lines.append(
            f"PAUSE_TIMEOUT {timeout}, other classes busy: pauses after gaps of {sorted(set(paused_gaps))} cycles, "
            f"none after gaps of {sorted(set(kept_gaps))}, {forced} forced pauses at dword 57"
        )

    async def quiet(self, timeout, effective):
        """Class 0 alone: early closes after a short message and in a long message's dry spell."""
        env = self.env
        driver = self.driver

        # a short message, then nothing: end and pad
        for phase in range(SLOT):
            await self.align(phase)
            record = await driver.send(env.rng.randbytes(SHORT_MESSAGE), [0, 0])
            await self.settle(effective)
            ends = [b for b in self.tracker.of(0, record.message) if b.kind == "end"]
            if len(ends) != 1 or not ends[0].pad:
                self.fail(
                    f"PAUSE_TIMEOUT {timeout}: a lone 64-byte message did not end in a flit closed with a pad "
                    f"({ends})"
                )
                continue
            self.close_window("end", timeout, effective, record.handshakes[-1], ends[0])

        # a dry spell just short of the time-out, then one well past it
        for phase in range(SLOT):
            await self.align(phase)
            gaps = clamp([0, 0, effective - 1, 0, effective + 200])
            record = await driver.send(env.rng.randbytes(LONG_MESSAGE), gaps)
            await self.settle(effective)
            boundaries = self.tracker.of(0, record.message)
            pauses = [b for b in boundaries if b.kind == "pause" and not (b.forced_shape and record.dwords - b.offset == 1)]
            want = 4 * BEAT_DWORDS
            if [b.offset for b in pauses] != [want] or not pauses[0].pad:
                found = [(b.offset, b.how, b.pad) for b in pauses]
                self.fail(
                    f"PAUSE_TIMEOUT {timeout}: class 0 alone, gaps of {gaps[2]} and {gaps[4]} cycles before beats 2 "
                    f"and 4: expected one pause with a pad after dword {want}, found (offset, kind, pad) {found}"
                )
                continue
            self.close_window("pause", timeout, effective, record.handshakes[3], pauses[0])

        # two short messages one cycle short of the time-out apart share a flit
        first = await driver.send(env.rng.randbytes(SHORT_MESSAGE), [0, 0])
        second = await driver.send(env.rng.randbytes(SHORT_MESSAGE), [effective - 1, 0])
        await self.settle(effective)
        gap = second.handshakes[0] - first.handshakes[-1] - 1
        ends = [b for b in self.tracker.of(0, first.message) + self.tracker.of(0, second.message) if b.kind == "end"]
        if len(ends) != 2 or ends[0].pad or ends[0].flit != ends[1].flit:
            self.fail(
                f"PAUSE_TIMEOUT {timeout}: two messages {gap} cycles apart, less than the time-out, were not sent "
                f"in one flit without a pad between them"
            )

    async def limit_change(self, high=200, low=20, dry=100):
        """PAUSE_TIMEOUT written while class 0 alone has been dry since a message's end. The register takes
        effect at once, so a value below the cycles already counted closes the flit straight after the
        write, and a value raised early in the count moves the close out to the new value."""
        env = self.env
        side = self.side
        driver = self.driver

        # lowered below the count
        await side.write(REG_LIMITS, LIMITS_BASE | high << 16)
        await self.settle(high)
        record = await driver.send(env.rng.randbytes(SHORT_MESSAGE), [0, 0])
        await env.cycles(dry)
        begin = env.cycle
        await side.write(REG_LIMITS, LIMITS_BASE | low << 16)
        done = env.cycle
        await self.settle(high)
        ends = [b for b in self.tracker.of(0, record.message) if b.kind == "end"]
        if len(ends) != 1 or not ends[0].pad:
            self.fail(f"PAUSE_TIMEOUT lowered from {high} to {low}: the message's flit was not closed with a pad")
        else:
            flit = ends[0].flit
            self.lines.append(
                f"PAUSE_TIMEOUT lowered from {high} to {low} {begin - record.handshakes[-1]} cycles after the last "
                f"beat: flit on the lanes {flit - done} cycles after the write completed"
            )
            if not begin < flit <= done + CLOSE_LIMIT:
                self.fail(
                    f"PAUSE_TIMEOUT lowered from {high} to {low} in cycles {begin}-{done}, {dry} cycles after the last "
                    f"beat: the flit closed early reached the lanes in cycle {flit}, expected after the write and "
                    f"within {CLOSE_LIMIT} cycles of it"
                )

        # raised above the count
        await side.write(REG_LIMITS, LIMITS_BASE | low << 16)
        await self.settle(high)
        record = await driver.send(env.rng.randbytes(SHORT_MESSAGE), [0, 0])
        begin = env.cycle
        await side.write(REG_LIMITS, LIMITS_BASE | high << 16)
        await self.settle(high)
        last = record.handshakes[-1]
        ends = [b for b in self.tracker.of(0, record.message) if b.kind == "end"]
        overall = Window()
        for each in self.windows["end"].values():
            if each.trials and not each.empty:
                overall.add(each.low, each.high)
        if len(ends) != 1 or not ends[0].pad:
            self.fail(f"PAUSE_TIMEOUT raised from {low} to {high}: the message's flit was not closed with a pad")
        elif overall.trials and not overall.empty:
            took = ends[0].flit - last - high
            self.lines.append(
                f"PAUSE_TIMEOUT raised from {low} to {high} {begin - last} cycles after the last beat: flit on the "
                f"lanes {high} + {took} cycles after the last beat"
            )
            # the flit waits for the first slot after the close, and a slot after a block is one later
            if not overall.low <= took <= overall.high + SLOT:
                self.fail(
                    f"PAUSE_TIMEOUT raised from {low} to {high} {begin - last} cycles after the last beat: the flit "
                    f"closed early reached the lanes {high} + {took} cycles after the last beat, expected {high} + "
                    f"{overall.low} to {high} + {overall.high + SLOT} as at a fixed {high}"
                )

    def report(self):
        """The latency windows per time-out, and the check that one latency fits every time-out."""
        for kind, per_timeout in self.windows.items():
            overall = Window("time-outs")
            for timeout, window in per_timeout.items():
                self.lines.append(f"PAUSE_TIMEOUT {timeout}: last beat to the early-closed flit ({kind}): "
                                  f"time-out + {window.text()}")
                if window.empty:
                    self.fail(f"PAUSE_TIMEOUT {timeout}: the {kind} close does not follow the last beat by a fixed time")
                elif window.trials:
                    overall.add(window.low, window.high)
            self.lines.append(f"every time-out, {kind} close: time-out + {overall.text()}")
            if overall.empty:
                self.fail(f"the {kind} close latency minus the time-out differs between time-outs: " + "; ".join(
                    f"{timeout}: {window.text()}" for timeout, window in per_timeout.items()))
            elif overall.trials and overall.low > CLOSE_LIMIT:
                self.fail(f"the {kind} close comes the time-out plus {overall.low} cycles after the last beat, "
                          f"more than the {CLOSE_LIMIT} allowed")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def pause_timeout(dut):
    """At PAUSE_TIMEOUT 0, 1, 2, 16, 100 and 255 a class's message is paused only after its source has been
    dry for the time-out and always after a dry spell a margin longer while another class has data, and
    a flit is closed early only after nothing has been ready for the time-out, a fixed time later at
    every value."""
    env = Env(dut, mode="loop", seed=SEED + 60)
    await env.start(max_cycles=600_000)
    await env.wait_link_up()
    run = PauseRun(env)
    for timeout in TIMEOUTS:
        await env.a.write(REG_LIMITS, LIMITS_BASE | timeout << 16)
        value = await env.a.read(REG_LIMITS)
        if value != LIMITS_BASE | timeout << 16:
            env.fail(f"LIMITS reads {value:#x} after {LIMITS_BASE | timeout << 16:#x} was written")
        effective = max(timeout, 1)
        await run.busy(timeout, effective)
        await run.quiet(timeout, effective)
        dut._log.info(f"PAUSE_TIMEOUT {timeout} done at cycle {env.cycle}")
    await run.limit_change()
    run.report()
    for line in run.lines:
        dut._log.info(line)
    dut._log.info(f"{run.tracker.flits} new payload flits, {run.tracker.pads} with a pad; {env.summary()}")
    env.check()


def test_pause():
    from test_top import LOOP_SOURCES, run_top

    run_top("top_loop", "um_loop_tb", LOOP_SOURCES, "pause_timeout", test_module="test_pause")
