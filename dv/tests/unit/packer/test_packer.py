"""Message packer unit tests: every flit is decoded with the specification's rules."""

import fcntl
import os
import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from cocotb_run import REPO_ROOT, build_root, run
from packer_model import CODE_PAUSE, FlitDecoder, Message, group_parity, message_id

CLASSES = 4
BEAT_WIDTH = 256
KEEP_WIDTH = 32
ROW_BITS = 8
START_ROWS = 16
WATCHDOG_MS = 20
DEBUG = bool(os.environ.get("PACKER_DEBUG"))
SEED_OFFSET = int(os.environ.get("PACKER_SEED_OFFSET", "0"))


class Source:
    """AXI4-Stream source of one class with random gaps inside and between messages."""

    def __init__(self, cls, rng, messages, inner_gap=(0.0, 0, 0), outer_gap=(0.0, 0, 0)):
        self.cls = cls
        self.rng = rng
        self.messages = messages
        self.inner_gap = inner_gap
        self.outer_gap = outer_gap
        self.message = 0
        self.beat = 0
        self.wait = 0
        self.valid = False

    def done(self):
        return self.message >= len(self.messages)

    def _gap(self, gap):
        chance, low, high = gap
        return self.rng.randint(low, high) if self.rng.random() < chance else 0

    def drive(self):
        if self.valid or self.done():
            return
        if self.wait:
            self.wait -= 1
            return
        self.valid = True

    def current(self):
        message = self.messages[self.message]
        return message, message.beats[self.beat]

    def accepted(self):
        message, beat = self.current()
        if self.beat == 0:
            message.head_taken = True
        self.valid = False
        if beat[2]:
            self.message += 1
            self.beat = 0
            self.wait = self._gap(self.outer_gap)
        else:
            self.beat += 1
            self.wait = self._gap(self.inner_gap)


class Credit:
    """Far receive buffer: rows come back a random delay after they were consumed."""

    def __init__(self, rng, rows=128, delay=(0, 0)):
        self.rng = rng
        self.rows = [rows] * CLASSES
        self.delay = delay
        self.returns = []

    def consume(self, cls, cycle):
        assert self.rows[cls] > 0, f"class {cls} consumed a row it did not have"
        self.rows[cls] -= 1
        self.returns.append((cycle + self.rng.randint(*self.delay), cls))

    def tick(self, cycle):
        keep = []
        for due, cls in self.returns:
            if due <= cycle:
                self.rows[cls] += 1
            else:
                keep.append((due, cls))
        self.returns = keep


class Harness:
    def __init__(self, dut, seed, sources, credit, ready="always", pause_timeout=16):
        self.dut = dut
        self.rng = random.Random(seed)
        self.sources = sources
        self.credit = credit
        self.ready_mode = ready
        self.pause_timeout = pause_timeout
        self.decoder = FlitDecoder()
        self.cycle = 0
        self.beats = []
        self.drops = 0
        self.aborts = 0
        self.flit_times = []
        self.rst_n = 1
        self.accept = 1
        self.session_end = 0
        self.previous_flit = None
        self.flits_started = 0
        self.dword_log = []
        # With spoil_allowed, a beat whose group 0 parity is flipped is taken as spoiled, every
        # later beat must be spoiled too, and a flit with a spoiled beat is not decoded
        self.spoil_allowed = False
        self.spoiled_at = None
        self.flit_spoiled = False

    async def start(self, reset_cycles=3):
        # A later run in the same test reuses the clock and resets the packer again
        if getattr(self.dut, "_packer_clock", None) is None:
            self.dut.rst_n.value = 0
            self.dut._packer_clock = Clock(self.dut.clk, 10, unit="ns")
            self.dut._packer_clock.start()
        else:
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.dut.s_tvalid.value = 0
        self.dut.s_tdata.value = 0
        self.dut.s_tkeep.value = 0
        self.dut.s_tlast.value = 0
        self.dut.flit_ready.value = 0
        self.dut.accept_messages.value = 1
        self.dut.session_end.value = 0
        self.dut.pause_timeout.value = self.pause_timeout
        self.dut.rows_available.value = 0
        for _ in range(reset_cycles):
            await FallingEdge(self.dut.clk)
        self.rst_n = 1

    def ready_now(self):
        mode = self.ready_mode
        if mode == "always" or mode == "x4":
            return 1
        if mode == "x2":
            return int(self.cycle % 2 == 0)
        if mode == "x1":
            return int(self.cycle % 4 == 0)
        return int(self.rng.random() < 0.5)

    def on_reset(self):
        # Everything in the packer and in the decoder is lost
        self.beats = []
        self.flit_spoiled = False
        self.previous_flit = None
        self.decoder.session_end()

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.credit.tick(self.cycle)
        valid = 0
        data = 0
        keep = 0
        last = 0
        for source in self.sources:
            source.drive()
            if source.valid:
                _, beat = source.current()
                valid |= 1 << source.cls
                data |= beat[0] << (BEAT_WIDTH * source.cls)
                keep |= beat[1] << (KEEP_WIDTH * source.cls)
                last |= int(beat[2]) << source.cls
        rows = 0
        driven_rows = []
        for cls in range(CLASSES):
            value = min(self.credit.rows[cls], (1 << ROW_BITS) - 1)
            driven_rows.append(value)
            rows |= value << (ROW_BITS * cls)
        ready = self.ready_now()
        dut.rst_n.value = self.rst_n
        dut.accept_messages.value = self.accept
        dut.session_end.value = self.session_end
        dut.s_tvalid.value = valid
        dut.s_tdata.value = data
        dut.s_tkeep.value = keep
        dut.s_tlast.value = last
        dut.rows_available.value = rows
        dut.flit_ready.value = ready

        await ReadOnly()
        tready = int(dut.s_tready.value)
        consume = int(dut.row_consume.value)
        flit_valid = int(dut.flit_valid.value)
        if not self.rst_n:
            assert tready == 0, "tready high in reset"
        if not self.accept:
            assert tready == 0, "tready high without accept_messages"
        assert int(dut.other_events.value) == 0, "packer drives another unit's event"
        if self.rst_n:
            self.drops += int(dut.ingress_drop.value)
            self.aborts += int(dut.ingress_abort.value)
        for cls in range(CLASSES):
            if consume >> cls & 1 and self.rst_n:
                self.credit.consume(cls, self.cycle)
        for source in self.sources:
            if source.valid and tready >> source.cls & 1:
                if source.beat == 0:
                    report = driven_rows[source.cls] - (consume >> source.cls & 1)
                    assert report >= START_ROWS, f"class {source.cls} started with {report} rows"
                source.accepted()

        # Flit output
        flit_data = int(dut.flit_data.value) if flit_valid else 0
        flit_last = int(dut.flit_last.value)
        live = self.rst_n and not self.session_end
        if live and self.previous_flit is not None:
            assert flit_valid, "flit valid dropped while not taken"
            assert flit_data == self.previous_flit, "flit data changed while not taken"
        if live and self.beats:
            assert flit_valid, "flit valid dropped before beat 7"
        self.previous_flit = None
        if flit_valid and live:
            parity_error = int(dut.flit_parity.value) ^ group_parity(flit_data)
            if self.spoil_allowed:
                if self.spoiled_at is None and parity_error == 1:
                    self.spoiled_at = self.cycle
                spoiled = self.spoiled_at is not None
                assert parity_error == int(spoiled), \
                    f"beat parity off by 0x{parity_error:x}, cycle {self.cycle}"
            else:
                spoiled = False
                assert parity_error == 0, f"flit parity does not match the beat, cycle {self.cycle}"
            if ready:
                assert flit_last == (len(self.beats) == 7), "last is not on beat 7"
                self.beats.append(flit_data)
                self.flit_spoiled |= spoiled
                if flit_last and self.flit_spoiled:
                    self.beats = []
                    self.flit_spoiled = False
                elif flit_last:
                    flit = b"".join(b.to_bytes(32, "little") for b in self.beats)
                    self.beats = []
                    before = self.decoder.data_dwords
                    if DEBUG:
                        count = flit[1] >> 4
                        records = [f"{flit[241 - r] >> 6}:{flit[241 - r] & 63}" for r in range(count)]
                        dut._log.info("cycle %d flit records %s", self.cycle, " ".join(records))
                    self.decoder.decode(flit)
                    self.flit_times.append(self.cycle)
                    self.dword_log.append((self.cycle, self.decoder.data_dwords - before))
            else:
                self.previous_flit = flit_data
        self.cycle += 1

    async def run_until_done(self, max_cycles, settle=None):
        settle = settle if settle is not None else 4 * self.pause_timeout + 64
        quiet = 0
        while quiet < settle:
            await self.step()
            assert self.cycle < max_cycles, "watchdog: traffic did not finish"
            if all(source.done() for source in self.sources):
                quiet += 1

    def check_streams(self, complete=True, barrier=None):
        """Each class's decoded stream against what its source sent."""
        for source in self.sources:
            cls = source.cls
            decoded = self.decoder.delivered[cls]
            expected = [m for m in source.messages if m.outcome != "drop"]
            last_index = -1
            for status, dwords in decoded:
                ident = message_id(dwords)
                assert ident is not None, f"class {cls} delivered a message with no id"
                assert ident[0] == cls, f"class {cls} delivered a class {ident[0]} message"
                index = ident[1]
                assert index > last_index, f"class {cls} message {index} out of order"
                last_index = index
                message = source.messages[index]
                if status == "ok":
                    assert message.outcome == "ok", f"class {cls} message {index} should be aborted"
                    assert dwords == message.dwords, f"class {cls} message {index} corrupted"
                else:
                    assert message.outcome == "abort", f"class {cls} message {index} aborted"
                message.delivered = True
            for message in expected:
                if message.delivered:
                    continue
                if complete or barrier is None or message.index >= barrier[cls]:
                    raise AssertionError(f"class {cls} message {message.index} lost")

    def data_rate(self, start, end):
        dwords = sum(count for cycle, count in self.dword_log if start <= cycle < end)
        return dwords / (end - start)


def make_messages(rng, cls, count, sizes, faults=0.0):
    messages = []
    for index in range(count):
        size = rng.choice(sizes) if isinstance(sizes, list) else sizes(rng)
        fault = None
        if faults and rng.random() < faults:
            fault = rng.choice(["middle_keep", "last_keep", "long", "short"])
            if fault == "long":
                size = rng.choice([516, 544, 640])
                fault = None
            elif fault == "short":
                size = 4
                fault = None
        messages.append(Message(cls, index, size, rng, fault))
    return messages


def random_size(rng):
    return 4 * rng.randint(2, 128)


async def traffic(dut, seed, count, sizes=random_size, faults=0.0, inner=(0.0, 0, 0),
                  outer=(0.0, 0, 0), credit=None, ready="always", pause_timeout=16,
                  max_cycles=200000):
    seed += SEED_OFFSET
    rng = random.Random(seed)
    sources = [
        Source(cls, random.Random(seed * 10 + cls),
               make_messages(rng, cls, count, sizes, faults), inner, outer)
        for cls in range(CLASSES)
    ]
    harness = Harness(dut, seed, sources, credit or Credit(rng, 128, (1, 1)), ready,
                      pause_timeout)
    await harness.start()
    await harness.run_until_done(max_cycles)
    harness.check_streams()
    decoder = harness.decoder
    dut._log.info("seed %d: %d flits, %d pads, %d starts, %d pauses, %d aborts, %d split",
                  seed, decoder.flits, decoder.pads, decoder.starts, decoder.pauses,
                  decoder.abort_records, decoder.splits)
    expected_drops = sum(m.outcome == "drop" for s in sources for m in s.messages)
    expected_aborts = sum(m.outcome == "abort" for s in sources for m in s.messages)
    assert harness.drops == expected_drops, f"{harness.drops} drops, expected {expected_drops}"
    assert harness.aborts == expected_aborts, f"{harness.aborts} aborts, expected {expected_aborts}"
    return harness


@cocotb.test(timeout_time=WATCHDOG_MS * 20, timeout_unit="ms")
async def random_sizes(dut):
    harness = await traffic(dut, 11, 250, outer=(0.3, 1, 6))
    dut._log.info("flits %d, pads %d", harness.decoder.flits, harness.decoder.pads)


@cocotb.test(timeout_time=WATCHDOG_MS * 20, timeout_unit="ms")
async def source_pauses(dut):
    await traffic(dut, 12, 60, inner=(0.15, 1, 200), outer=(0.2, 1, 30), pause_timeout=8)


@cocotb.test(timeout_time=WATCHDOG_MS * 20, timeout_unit="ms")
async def credit_starvation(dut):
    rng = random.Random(13)
    await traffic(dut, 13, 40, credit=Credit(rng, 20, (20, 200)))


@cocotb.test(timeout_time=WATCHDOG_MS * 20, timeout_unit="ms")
async def back_to_back_partial(dut):
    # One class alone and then all classes, every last beat partial
    sizes = [36, 68, 100, 132, 260, 484, 8, 12]
    await traffic(dut, 14, 250, sizes=sizes)


@cocotb.test(timeout_time=WATCHDOG_MS * 20, timeout_unit="ms")
async def bad_keep_and_long(dut):
    harness = await traffic(dut, 15, 150, faults=0.3, outer=(0.2, 1, 4))
    assert harness.aborts > 10 and harness.drops > 3


@cocotb.test(timeout_time=WATCHDOG_MS * 20, timeout_unit="ms")
async def backpressure(dut):
    for index, mode in enumerate(["x4", "x2", "x1", "random"]):
        harness = await traffic(dut, 16 + index, 40, ready=mode)
        dut._log.info("ready %s: %d flits", mode, harness.decoder.flits)


@cocotb.test(timeout_time=WATCHDOG_MS * 20, timeout_unit="ms")
async def short_messages(dut):
    # Record-limited flits: 8 to 32-byte messages
    await traffic(dut, 21, 200, sizes=[8, 12, 16, 20, 24, 28, 32])


@cocotb.test(timeout_time=WATCHDOG_MS * 5, timeout_unit="ms")
async def continuation_of_59_dwords(dut):
    # One class of 468-byte messages: a flit with a start record carries 58 dwords, which leaves a
    # continuation of exactly 59 dwords. It cannot end in a flit of its own, so the packer must
    # pause it at dword 57 (a pause record and position 57) and end it in the next flit.
    rng = random.Random(57)
    sources = [Source(0, rng, [Message(0, index, 468, rng) for index in range(12)])]
    sources += [Source(cls, rng, []) for cls in range(1, CLASSES)]
    harness = Harness(dut, 57, sources, Credit(rng, 128, (1, 1)))
    shapes = []
    decode = harness.decoder.decode

    def watch(flit):
        count = flit[1] >> 4
        shapes.append(tuple((flit[241 - record] >> 6, flit[241 - record] & 63) for record in range(count)))
        return decode(flit)

    harness.decoder.decode = watch
    await harness.start()
    await harness.run_until_done(20000)
    harness.check_streams()
    forced = sum(1 for shape in shapes if shape == ((0, CODE_PAUSE), (0, 57)))
    dut._log.info("%d flits, %d paused at dword 57", len(shapes), forced)
    assert forced, f"no flit paused at dword 57: record shapes {sorted(set(shapes))}"


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def refill_behind_last_beat(dut):
    # Two whole flits wait at the output. Seven beats of the first are taken and its last
    # beat is held while the next flit, with twelve records, fills in behind it up to a
    # message end two dwords past what the beats taken have freed.
    rng = random.Random(51)
    sizes = [232, 232] + [8] * 10 + [16, 128, 64, 64]
    sources = [Source(0, rng, [Message(0, i, size, rng) for i, size in enumerate(sizes)])]
    sources += [Source(cls, rng, []) for cls in range(1, CLASSES)]
    harness = Harness(dut, 51, sources, Credit(rng, 128, (1, 1)))
    harness.ready_now = lambda: int(60 <= harness.cycle < 67 or harness.cycle >= 107)
    await harness.start()
    await harness.run_until_done(2000)
    harness.check_streams()
    assert harness.decoder.flits >= 4


async def interrupted(dut, seed, kind):
    """Session end or reset in the middle of traffic, then traffic again."""
    rng = random.Random(seed)
    sources = [
        Source(cls, random.Random(seed * 10 + cls),
               make_messages(rng, cls, 30, random_size, 0.1), (0.1, 1, 20), (0.2, 1, 5))
        for cls in range(CLASSES)
    ]
    harness = Harness(dut, seed, sources, Credit(rng, 128, (1, 1)), "random", 16)
    await harness.start()
    for _ in range(400):
        await harness.step()
    # Messages whose head was taken are the ones the event may discard
    barrier = []
    for source in sources:
        started = [m.index for m in source.messages if m.head_taken]
        barrier.append((max(started) + 1) if started else 0)
    if kind == "session":
        harness.accept = 0
        await harness.step()
        harness.session_end = 1
        await harness.step()
        harness.session_end = 0
        harness.on_reset()
        for _ in range(5):
            await harness.step()
        harness.accept = 1
    else:
        harness.rst_n = 0
        await harness.step()
        await harness.step()
        harness.on_reset()
        for source in sources:
            # The sources are reset too and start a fresh message
            if source.beat:
                source.message += 1
                source.beat = 0
            source.valid = False
            source.wait = 0
        harness.rst_n = 1
        harness.credit = Credit(rng, 128, (1, 1))
        barrier = []
        for source in sources:
            barrier.append(source.message)
    await harness.run_until_done(100000)
    harness.check_streams(complete=False, barrier=barrier)
    return harness, barrier


@cocotb.test(timeout_time=WATCHDOG_MS * 20, timeout_unit="ms")
async def session_end_under_traffic(dut):
    harness, _ = await interrupted(dut, 31, "session")
    # Drops: short messages plus every taken message that was not delivered. A message that
    # was to be aborted counts as a drop if the session ended before its abort beat was taken,
    # and as an abort otherwise, so it is allowed on either side.
    taken = [m for s in harness.sources for m in s.messages if m.head_taken]
    lost = sum(1 for m in taken if m.outcome == "ok" and not m.delivered)
    cut = sum(1 for m in taken if m.outcome == "abort" and not m.delivered)
    short = sum(1 for m in taken if m.outcome == "drop")
    delivered_aborts = sum(1 for m in taken if m.outcome == "abort" and m.delivered)
    assert lost > 0, "the session end discarded nothing"
    assert lost + short <= harness.drops <= lost + short + cut, (
        f"{harness.drops} drops, expected {lost} + {short} and up to {cut} cut aborts"
    )
    assert harness.drops + harness.aborts == lost + short + cut + delivered_aborts, (
        f"{harness.drops} drops and {harness.aborts} aborts for {lost + short + cut} discarded "
        f"and {delivered_aborts} aborted messages"
    )


@cocotb.test(timeout_time=WATCHDOG_MS * 20, timeout_unit="ms")
async def reset_under_traffic(dut):
    await interrupted(dut, 32, "reset")


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def first_cycle_after_reset(dut):
    rng = random.Random(41)
    sources = [Source(cls, rng, [Message(cls, 0, 64, rng)]) for cls in range(CLASSES)]
    harness = Harness(dut, 41, sources, Credit(rng, 128, (1, 1)))
    dut.rst_n.value = 0
    dut.pause_timeout.value = harness.pause_timeout
    Clock(dut.clk, 10, unit="ns").start()
    harness.rst_n = 0
    for source in sources:
        source.drive()
    await harness.step()
    await harness.step()
    assert all(not s.messages[0].head_taken for s in sources), "beat taken in reset"
    harness.rst_n = 1
    await harness.step()
    assert all(s.messages[0].head_taken for s in sources), "first cycle after reset took no beat"
    await harness.run_until_done(5000)
    harness.check_streams()


THROUGHPUT_SIZES = [64, 68, 100, 132, 196, 228, 260, 512]


@cocotb.test(timeout_time=WATCHDOG_MS * 20, timeout_unit="ms")
async def throughput(dut):
    figures = []
    for size in THROUGHPUT_SIZES:
        rng = random.Random(size)
        count = max(8, 40000 // size)
        sources = [
            Source(cls, rng, make_messages(rng, cls, count, [size])) for cls in range(CLASSES)
        ]
        harness = Harness(dut, size, sources, Credit(rng, 128, (0, 0)), "always", 16)
        await harness.start()
        for _ in range(1200):
            await harness.step()
        rate = harness.data_rate(200, 1200)
        assert harness.decoder.pads == 0, f"{size}-byte messages: pad while data was ready"
        figures.append((size, rate))
        await harness.run_until_done(100000)
        harness.check_streams()
    report = ", ".join(f"{size} B: {rate:.3f}" for size, rate in figures)
    dut._log.info("packer data dwords per cycle: %s", report)
    Path(build_root() / "packer" / "throughput.txt").write_text(report + "\n", encoding="utf-8")
    for size, rate in figures:
        # 90% of 32 bytes per cycle, with the alignment-block share taken off the lanes
        assert rate >= 0.9 * 8 * 1025 / 1024, f"{size}-byte messages: {rate:.3f} dwords per cycle"


RTL = [
    "um_pkg.sv",
    "lib/um_vote_reg.sv",
    "if/um_axis_bank_if.sv",
    "if/um_credit_if.sv",
    "if/um_flit_if.sv",
    "if/um_link_status_if.sv",
    "packer/um_packer_pkg.sv",
    "packer/um_packer_ingress.sv",
    "packer/um_packer_arbiter.sv",
    "packer/um_packer_flit_buffer.sv",
    "packer/um_msg_packer.sv",
]
SOURCES = [
    "dv/checkers/um_reset_seen.sv",
    "dv/checkers/um_msg_packer_checker.sv",
    "dv/tests/unit/packer/um_msg_packer_tb.sv",
]


def run_case(testcase):
    # Every case shares one build, so parallel workers take turns on it
    lock_path = build_root() / "packer.lock"
    lock_path.parent.mkdir(parents=True, exist_ok=True)
    with open(lock_path, "w", encoding="utf-8") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        results = run(
            name="packer",
            toplevel="um_msg_packer_tb",
            rtl=RTL,
            sources=SOURCES,
            testcase=testcase,
            build_args=["-Wno-fatal"],
        )
    from cocotb_tools.runner import get_results

    _, failures = get_results(results)
    assert failures == 0, f"{testcase} failed"


CASES = [
    "random_sizes",
    "source_pauses",
    "credit_starvation",
    "back_to_back_partial",
    "bad_keep_and_long",
    "backpressure",
    "short_messages",
    "refill_behind_last_beat",
    "continuation_of_59_dwords",
    "session_end_under_traffic",
    "reset_under_traffic",
    "first_cycle_after_reset",
    "throughput",
]


@pytest.mark.parametrize("testcase", CASES)
def test_packer(testcase):
    run_case(testcase)


if __name__ == "__main__":
    pytest.main([__file__])
