"""Top-level environment: two links (or one looped back), lane channel, message traffic and scoreboard."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

from channel import LANE_LATENCY, Direction, LaneMonitor, galois_checker

CLOCK_NS = 12.5
# ports stay closed for this many cycles after rst_n rises (specification, Clock and reset)
RESET_DELAY = 2
LENGTH = os.environ.get("UM_TOP_LENGTH", "short")
LONG = LENGTH == "long"

# registers
REG_ID = 0x000
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_LANE_STATUS = 0x010
REG_IRQ_STATUS = 0x014
REG_REPLAY_TIMER = 0x020
REG_ROUND_TRIP = 0x024
REG_LIMITS = 0x028
REG_DEGRADE_WINDOW = 0x02C
REG_DEGRADE_THRESHOLD = 0x030
REG_TRAIN_TIMEOUT = 0x034
REG_OCCUPANCY = 0x038
REG_LANE_CORRECTED = 0x040
REG_LANE_BLOCK_ERRORS = 0x050
REG_COUNTERS = 0x060
REG_RECEIVE_DISCARDED = 0x0C0
COUNTER_NAMES = [
    "FLITS_SENT",
    "FLITS_RECEIVED",
    "UNCORRECTABLE",
    "CRC_ERRORS",
    "DUPLICATES",
    "HOLD_OVERFLOWS",
    "NAKS_SENT",
    "GOBACKS_SENT",
    "REPLAYS_SELECTIVE",
    "REPLAYS_GOBACK",
    "REPLAY_TIMEOUTS",
    "ESCALATIONS",
    "IGNORED",
    "PROTOCOL_ERRORS",
    "INGRESS_DROPS",
    "INGRESS_ABORTS",
    "RETRY_DISCARDED",
    "RETRAINS",
    "DEGRADES",
    "SESSION_ENDS",
]


IRQ_CAUSES = [
    "LINK_UP",
    "LINK_DOWN",
    "RETRAIN",
    "DEGRADE",
    "FATAL",
    "FAR_RESET",
    "INGRESS",
    "UNCORRECTABLE",
    "ESCALATION",
    "PROTOCOL",
    "HOLD_OVERFLOW",
]
STATE_NAMES = ["disabled", "lock", "exchange", "check", "up", "retrain", "failed"]
STATE_UP = 4
WIDTH_CODES = {0: 0, 1: 1, 2: 2, 3: 4}


def decode_status(value):
    """STATUS fields, with the widths as lane counts and the maps as lists of logical lanes."""
    tx_width = WIDTH_CODES[(value >> 3) & 3]
    rx_width = WIDTH_CODES[(value >> 5) & 3]
    return {
        "state": value & 7,
        "tx_width": tx_width,
        "rx_width": rx_width,
        "session": (value >> 7) & 1,
        "confirmed": (value >> 8) & 1,
        "reversed": (value >> 9) & 1,
        "tx_map": [(value >> (16 + 2 * slot)) & 3 for slot in range(tx_width)],
        "rx_map": [(value >> (24 + 2 * slot)) & 3 for slot in range(rx_width)],
    }


def decode_lane_status(value):
    return {
        "locked": value & 0xF,
        "rx_good": (value >> 4) & 0xF,
        "far_good": (value >> 8) & 0xF,
        "degraded": (value >> 12) & 0xF,
    }


class TestFailure(AssertionError):
    __test__ = False


def random_pauses(rng, rate):
    while True:
        yield 1 if rng.random() < rate else 0


def set_signal(handle, value):
    handle.value = value


class Side:
    """One link instance: message ports, registers and the scoreboard of what it sent."""

    def __init__(self, env, prefix):
        dut = env.dut
        self.env = env
        self.prefix = prefix
        self.name = prefix.rstrip("_").upper()
        self.rst_n = getattr(dut, f"{prefix}rst_n")
        self.tx_data = getattr(dut, f"{prefix}phy_tx_data")
        self.tx_idle = getattr(dut, f"{prefix}phy_tx_idle")
        self.rx_data = getattr(dut, f"{prefix}phy_rx_data")
        self.rx_valid = getattr(dut, f"{prefix}phy_rx_valid")
        self.signal_detect = getattr(dut, f"{prefix}phy_signal_detect")
        self.sources = []
        self.sinks = []
        for index in range(4):
            source = AxiStreamSource(
                AxiStreamBus.from_prefix(dut, f"{prefix}s_axis{index}"),
                dut.clk,
                self.rst_n,
                reset_active_level=False,
            )
            sink = AxiStreamSink(
                AxiStreamBus.from_prefix(dut, f"{prefix}m_axis{index}"),
                dut.clk,
                self.rst_n,
                reset_active_level=False,
            )
            source.log.setLevel("WARNING")
            sink.log.setLevel("WARNING")
            self.sources.append(source)
            self.sinks.append(sink)
        self._apb = None
        # scoreboard: what this side's sources sent, per class, and what the far end delivered
        self.sent = [[] for _ in range(4)]
        self.delivered = [[] for _ in range(4)]
        self.delivered_bytes = []  # (cycle, bytes) at this side's sinks
        self.sent_count = [0] * 4
        self.lost_ok = [0] * 4  # messages allowed to be lost at a session end
        self.gaps_allowed = 0
        self.gaps = [0] * 4
        self.skipped = [0] * 4
        self.queued = [0] * 4
        self.flushed = 0
        self.peer = None

    @property
    def apb(self):
        # made on first use: an idle master still costs a trigger every cycle
        if self._apb is None:
            dut = self.env.dut
            self._apb = ApbMaster(ApbBus.from_prefix(dut, f"{self.prefix}apb"), dut.clk)
            self._apb.log.setLevel("WARNING")
        return self._apb

    async def read(self, address):
        data = await self.apb.read(address)
        return data if isinstance(data, int) else int.from_bytes(data, "little")

    async def write(self, address, value):
        await self.apb.write(address, value)

    async def counters(self):
        values = {}
        for index, name in enumerate(COUNTER_NAMES):
            values[name] = await self.read(REG_COUNTERS + 4 * index)
        return values

    async def status(self):
        return decode_status(await self.read(REG_STATUS))

    async def lane_status(self):
        return decode_lane_status(await self.read(REG_LANE_STATUS))

    async def irq_causes(self):
        value = await self.read(REG_IRQ_STATUS)
        return {name for bit, name in enumerate(IRQ_CAUSES) if value >> bit & 1}

    def set_backpressure(self, rate, rng):
        for sink in self.sinks:
            if rate:
                sink.set_pause_generator(random_pauses(random.Random(rng.random()), rate))
            else:
                sink.clear_pause_generator()

    def set_source_pauses(self, rate, rng):
        for source in self.sources:
            if rate:
                source.set_pause_generator(random_pauses(random.Random(rng.random()), rate))
            else:
                source.clear_pause_generator()


class HoldProbe:
    """Hold-buffer occupancy and released flits of one receiving side, from the testbench probe on
    um_link's hold and released interfaces. `monitor` watches the direction into this side."""

    def __init__(self, env, side, monitor):
        dut = env.dut
        self.env = env
        self.name = side.name
        self.monitor = monitor
        self.occupancy = getattr(dut, f"{side.prefix}hold_occupancy")
        self.start = getattr(dut, f"{side.prefix}release_start")
        self.beat = getattr(dut, f"{side.prefix}release_beat")
        self.released = 0
        self.unknown = 0
        self.latencies = []  # (sequence number, cycles from the lost copy's last word)
        self.restart()

    def restart(self):
        self.peak = 0
        self.total = 0
        self.samples = 0

    def sample(self, cycle):
        occupancy = self.occupancy.value.to_unsigned()
        self.total += occupancy
        self.samples += 1
        if occupancy > self.peak:
            self.peak = occupancy
        if not self.start.value:
            return
        beat = self.beat.value.to_unsigned().to_bytes(32, "little")
        seq = int.from_bytes(beat[0:2], "little") & 0x3FF
        monitor = self.monitor
        sent = monitor.sent_payload.get(seq)
        # header and payload bytes only, since a replay carries fresh link control
        if sent is None:
            self.unknown += 1
            return
        if sent[0:2] != beat[0:2] or sent[2:28] != beat[6:32]:
            self.env.fail(f"{self.name} released a first beat for flit {seq} that differs from the flit sent")
            return
        self.released += 1
        failed = monitor.failed_at.pop(seq, None)
        if failed is not None:
            self.latencies.append((seq, cycle - failed))

    @property
    def mean(self):
        return self.total / self.samples if self.samples else 0.0


class Env:
    """Clock, resets, the channel loop and the checks shared by every top-level test."""

    def __init__(self, dut, mode="pair", seed=1, skew=None, reversed_lanes=(False, False), latency=LANE_LATENCY):
        self.dut = dut
        self.mode = mode
        self.rng = random.Random(seed)
        self.log = dut._log
        self.cycle = 0
        self.a = Side(self, "a_")
        self.b = Side(self, "b_") if mode == "pair" else self.a
        self.a.peer = self.b
        self.b.peer = self.a
        skew = skew or ((0, 0, 0, 0), (0, 0, 0, 0))
        self.ab = Direction("A->B", random.Random(seed + 1), latency, skew[0], reversed_lanes[0])
        self.ba = Direction("B->A", random.Random(seed + 2), latency, skew[1], reversed_lanes[1]) if mode == "pair" else None
        check = galois_checker()
        self.mon_ab = LaneMonitor("A->B" if mode == "pair" else "A->A", self.ab, self.log, check_galois=check)
        if mode == "pair":
            self.mon_ba = LaneMonitor("B->A", self.ba, self.log, check_galois=check)
            self.mon_ab.peer = self.mon_ba
            self.mon_ba.peer = self.mon_ab
        else:
            self.mon_ba = self.mon_ab
            self.mon_ab.peer = self.mon_ab
        # UM_FLIT_TRACE names a file that gets one line per idle or payload flit of both directions
        trace = os.environ.get("UM_FLIT_TRACE")
        if trace:
            self.trace = open(trace, "w")
            for monitor in {self.mon_ab, self.mon_ba}:
                monitor.trace = self.trace
        self.failures = []
        self.listed = []
        self.max_cycles = None
        self.in_reset = {self.a.name: True, self.b.name: True}
        self.hold_rx = {self.a.name: False, self.b.name: False}
        self.scoreboard_tasks = []
        self.probes = []

    # bring-up
    async def start(self, release_a=0, release_b=0, max_cycles=200_000):
        dut = self.dut
        self.max_cycles = max_cycles
        sides = [self.a] if self.mode == "loop" else [self.a, self.b]
        for side in sides:
            bus = ApbBus.from_prefix(dut, f"{side.prefix}apb")
            bus.psel.value = 0
            bus.penable.value = 0
            side.rst_n.value = 0
            side.rx_data.value = 0
            side.rx_valid.value = 0
            side.signal_detect.value = 0
        # rst_n is low from the first rising edge for at least four cycles. The reset tree's random
        # start can give a unit two low edges of its own, and the bound checkers, which arm on two
        # low edges in a row, rely on rst_n to keep the unit in reset after them.
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        cocotb.start_soon(self._channel_loop())
        for side in sides:
            for index in range(4):
                cocotb.start_soon(self._collect(side, index))
        await self.cycles(4)
        releases = sorted([(release_a, self.a)] + ([] if self.mode == "loop" else [(release_b, self.b)]), key=lambda r: r[0])
        elapsed = 0
        for when, side in releases:
            if when > elapsed:
                await self.cycles(when - elapsed)
                elapsed = when
            await self.release(side)

    async def release(self, side):
        await FallingEdge(self.dut.clk)
        side.rst_n.value = 1
        self.in_reset[side.name] = False

    async def reset(self, side, cycles=8):
        await FallingEdge(self.dut.clk)
        side.rst_n.value = 0
        self.in_reset[side.name] = True
        await self.cycles(cycles)
        await self.release(side)

    async def reset_both(self, cycles=8, stagger=0):
        """Hold both sides in reset together, then release A, and B `stagger` cycles later."""
        await FallingEdge(self.dut.clk)
        for side in (self.a, self.b):
            side.rst_n.value = 0
            self.in_reset[side.name] = True
        await self.cycles(cycles)
        if not stagger:
            await FallingEdge(self.dut.clk)
            for side in (self.a, self.b):
                side.rst_n.value = 1
                self.in_reset[side.name] = False
            return
        await self.release(self.a)
        await self.cycles(stagger)
        await self.release(self.b)

    async def wait_up_both(self, limit=30_000, step=128):
        """Poll STATUS until both sides are up with a confirmed session."""
        start = self.cycle
        while True:
            a = await self.a.status()
            b = await self.b.status()
            if a["state"] == STATE_UP and b["state"] == STATE_UP and a["confirmed"] and b["confirmed"]:
                return self.cycle - start
            if self.cycle - start > limit:
                raise TestFailure(
                    f"link not up with a confirmed session after {limit} cycles "
                    f"(A {STATE_NAMES[a['state']]} confirmed {a['confirmed']}, "
                    f"B {STATE_NAMES[b['state']]} confirmed {b['confirmed']})"
                )
            await self.cycles(step)

    def check_tail_delivered(self, side, marks, what):
        """Every message `side` sent from index marks[c] on was delivered, in order, at the end of the stream."""
        for msg_class in range(4):
            tail = side.sent[msg_class][marks[msg_class] :]
            got = side.peer.delivered[msg_class]
            if tail and got[len(got) - len(tail) :] != tail:
                missing = sum(1 for message in tail if message not in got)
                self.fail(
                    f"{side.name} class {msg_class}: {missing} of the {len(tail)} messages sent {what} "
                    f"were not delivered"
                )

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def _channel_loop(self):
        dut = self.dut
        pair = self.mode == "pair"
        a, b = self.a, self.b
        last_a = (None, None, None)
        last_b = (None, None, None)
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.max_cycles is not None and self.cycle > self.max_cycles:
                self.fail(f"watchdog: {self.max_cycles} cycles")
                raise TestFailure(f"watchdog: test still running after {self.max_cycles} cycles")
            a_data = a.tx_data.value.to_unsigned()
            a_idle = a.tx_idle.value.to_unsigned()
            a_words = tuple((a_data >> (64 * lane)) & 0xFFFFFFFFFFFFFFFF for lane in range(4))
            cycle = self.ab.push(a_words, a_idle)
            self.mon_ab.observe(a_words, a_idle, cycle)
            out = self.ab.pop()
            if pair:
                b_data = b.tx_data.value.to_unsigned()
                b_idle = b.tx_idle.value.to_unsigned()
                b_words = tuple((b_data >> (64 * lane)) & 0xFFFFFFFFFFFFFFFF for lane in range(4))
                cycle = self.ba.push(b_words, b_idle)
                self.mon_ba.observe(b_words, b_idle, cycle)
                back = self.ba.pop()
                last_b = self._drive(b, out, last_b)
                last_a = self._drive(a, back, last_a)
            else:
                last_a = self._drive(a, out, last_a)
            for probe in self.probes:
                probe.sample(self.cycle)

    def _drive(self, side, values, last):
        data, valid, detect = values
        side.rx_data.value = data
        if valid != last[1]:
            side.rx_valid.value = valid
        if detect != last[2]:
            side.signal_detect.value = detect
        return values

    def watch_hold(self):
        """Starts the hold-buffer probes of both sides (pair testbench only) and returns them as (A, B)."""
        if not self.probes:
            self.probes = [HoldProbe(self, self.a, self.mon_ba), HoldProbe(self, self.b, self.mon_ab)]
        return tuple(self.probes)

    def fail(self, text):
        self.failures.append(text)
        self.log.error(text)

    def fail_listed(self, kind, text):
        """A failure that the known issues list for this test, as an exception class of its own.
        check() raises it only when every other check has passed."""
        self.listed.append((kind, text))
        self.log.error(text)

    # traffic
    def message(self, rng, size):
        return bytes(rng.getrandbits(8) for _ in range(size))

    def send(self, side, msg_class, data):
        def complete(frame):
            # a frame cut short by a reset of its own side was never sent
            if self.in_reset[side.name]:
                side.flushed += 1
            else:
                side.sent[msg_class].append(data)

        side.queued[msg_class] += 1
        side.sources[msg_class].send_nowait(AxiStreamFrame(data, tx_complete=complete))

    async def _collect(self, side, index):
        sink = side.sinks[index]
        far = side.peer
        while True:
            frame = await sink.recv()
            data = bytes(frame.tdata)
            side.delivered_bytes.append((self.cycle, len(data)))
            expected = far.sent[index]
            got = side.delivered[index]
            got.append(data)
            pointer = side.pointer[index] if hasattr(side, "pointer") else 0
            if not hasattr(side, "pointer"):
                side.pointer = [0] * 4
            if pointer < len(expected) and data == expected[pointer]:
                side.pointer[index] = pointer + 1
                continue
            # a session end may lose a run of messages, never reorder or repeat them
            if far.gaps_allowed > far.gaps[index] and data in expected[pointer:]:
                found = expected.index(data, pointer)
                far.gaps[index] += 1
                far.skipped[index] += found - pointer
                side.pointer[index] = found + 1
                self.log.info(f"{side.name} class {index}: messages {pointer}..{found - 1} lost at a session end")
                continue
            self.fail(
                f"{side.name} class {index}: delivered message {len(got) - 1} ({len(data)} bytes) is not "
                f"message {pointer} sent by {far.name} ({len(expected)} sent)"
            )

    async def traffic(self, side, count, sizes=(8, 512), classes=(0, 1, 2, 3), gap=0):
        """Queue `count` random messages per class on `side` and return."""
        rng = self.rng
        for _ in range(count):
            for msg_class in classes:
                if isinstance(sizes, (list, tuple)) and len(sizes) == 2 and sizes[0] < sizes[1]:
                    size = 4 * rng.randint(sizes[0] // 4, sizes[1] // 4)
                else:
                    size = sizes[0]
                self.send(side, msg_class, self.message(rng, size))

    def up_flits(self):
        return [m.counts["idle"] + m.counts["payload"] for m in (self.mon_ab, self.mon_ba)]

    async def wait_link_up(self, limit=25_000, since=(0, 0)):
        """Wait for idle or payload flits both ways, which only an up side sends, after `since`."""
        start = self.cycle
        while True:
            up_ab, up_ba = (now - before for now, before in zip(self.up_flits(), since))
            if up_ab > 0 and up_ba > 0:
                return self.cycle - start
            if self.cycle - start > limit:
                raise TestFailure(
                    f"link not up after {limit} cycles (flits A->B {self.mon_ab.counts['flits']}, "
                    f"control {self.mon_ab.counts['control']}; B->A {self.mon_ba.counts['flits']})"
                )
            await self.cycles(64)

    async def drain(self, limit=100_000):
        """Wait until every sent message is delivered."""
        start = self.cycle
        sides = [self.a] if self.mode == "loop" else [self.a, self.b]
        while True:
            pending = sum(
                side.queued[c] - len(side.peer.delivered[c]) - side.skipped[c] - side.lost_ok[c]
                for side in sides
                for c in range(4)
            ) - sum(side.flushed for side in sides)
            if pending <= 0:
                return self.cycle - start
            if self.cycle - start > limit:
                detail = ", ".join(
                    f"{side.name}{c}:{len(side.peer.delivered[c])}/{len(side.sent[c])}"
                    for side in sides
                    for c in range(4)
                )
                raise TestFailure(f"{pending} messages not delivered after {limit} cycles ({detail})")
            await self.cycles(64)

    def check(self):
        """End-of-test checks: monitor errors, wire streams, galois cross-check."""
        monitors = [self.mon_ab] if self.mode == "loop" else [self.mon_ab, self.mon_ba]
        for monitor in monitors:
            monitor.finish_cuts()
            monitor.finish_galois()
            self.failures += monitor.errors
        pairs = [(self.mon_ab, self.a)] if self.mode == "loop" else [(self.mon_ab, self.a), (self.mon_ba, self.b)]
        for monitor, side in pairs:
            for msg_class in range(4):
                wire = [
                    b"".join(d.to_bytes(4, "little") for d in dwords)
                    for dwords in monitor.wire_before[msg_class] + monitor.wire_messages[msg_class]
                ]
                sent = side.sent[msg_class]
                if wire != sent[: len(wire)] and not side.gaps_allowed:
                    first = next(i for i, (w, s) in enumerate(zip(wire + [None], sent + [None])) if w != s)
                    self.fail(f"{monitor.name} class {msg_class}: wire message {first} differs from the message sent")
        if self.failures:
            also = f" (and {len(self.listed)} listed in the known issues)" if self.listed else ""
            raise TestFailure(f"{len(self.failures)} failures{also}, first: {self.failures[0]}")
        if self.listed:
            kind, text = self.listed[0]
            raise kind(text)

    def check_replay_counters(self, counters):
        """Once the link is quiet, each transmitter's replay counters equal the replays the lane monitor
        classified, and each receiver's NAK counters equal the NAKs its flits carried. `counters` maps
        the side names to their counters since rst_n."""
        for monitor, side in ((self.mon_ab, self.a), (self.mon_ba, self.b)):
            counts = monitor.counts
            values = counters[side.name]
            pairs = (
                ("REPLAYS_SELECTIVE", counts["selective_replays"], "selective replays"),
                ("REPLAYS_GOBACK", counts["goback_replays"], "go-back replays"),
                ("NAKS_SENT", counts["naks"], "selective NAKs"),
                ("GOBACKS_SENT", counts["gobacks"], "go-back NAKs"),
            )
            for name, seen, what in pairs:
                if values[name] != seen:
                    self.fail(f"{side.name} {name} reads {values[name]}, the monitor saw {seen} {what} {monitor.name}")

    def summary(self):
        parts = []
        for monitor in [self.mon_ab] if self.mode == "loop" else [self.mon_ab, self.mon_ba]:
            c = monitor.counts
            parts.append(
                f"{monitor.name}: flits {c['flits']} payload {c['new_payload']}+{c['replayed']} replayed, "
                f"idle {c['idle']}, bad {c['bad']}, corrected bytes {c['corrected_bytes']}, "
                f"NAKs {c['naks']}, go-backs {c['gobacks']}, max outstanding {c['max_outstanding']}"
            )
        return "; ".join(parts)
