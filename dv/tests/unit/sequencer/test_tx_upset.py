"""Upsets of the transmit framing state, with the sequencer and the lanes together."""

import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from cocotb_run import run
from sequencer_model import CRC_BYTE, FEC_BYTE, FLIT_CONTROL, FLIT_IDLE, crc64_xz, header_fields

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "tx_lanes"))
import lane_model as lm  # noqa: E402

MODE_FILLER, MODE_CONTROL, MODE_FLITS = 1, 2, 3
WIDTH_X1, WIDTH_X4 = 1, 3
WATCHDOG_US = 3000
POINTER_MASK = 0xF
# first, last and a 2-bit flit type, first at the top
FIRST_FLAG = 1 << 3


class Bench:
    def __init__(self, dut, width=WIDTH_X4):
        self.dut = dut
        self.width = width
        self.mode = MODE_FLITS
        self.retrain = 0
        self.cycle = 0
        self.words = []
        self.takes = []

    async def start(self, mode=MODE_FLITS):
        dut = self.dut
        self.mode = mode
        dut.rst_n.value = 0
        dut.retrain.value = 0
        dut.next_seq.value = 5
        self.drive()
        await Timer(1, unit="ns")
        Clock(dut.clk, 10, unit="ns").start()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def drive(self):
        self.dut.tx_mode.value = self.mode
        self.dut.tx_width.value = self.width
        self.dut.retrain.value = self.retrain

    async def step(self, upset=None):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.drive()
        if upset:
            upset()
        await ReadOnly()
        if int(dut.beat_valid.value) and int(dut.beat_ready.value):
            self.takes.append((self.cycle, int(dut.beat_first.value), int(dut.beat_last.value)))
        data = int(dut.phy_tx_data.value)
        self.words.append([(data >> (64 * lane)) & lm.WORD_MASK for lane in range(lm.LANES)])
        self.cycle += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def retrain_sequence(self, filler=300, control=400):
        """Retrain and training as the link manager runs them, shortened."""
        self.mode = MODE_FILLER
        self.retrain = 1
        await self.step()
        self.retrain = 0
        await self.run(filler)
        self.mode = MODE_CONTROL
        await self.run(control)
        self.mode = MODE_FLITS

    def pointer_upset(self, delta):
        pointer = self.dut.u_sequencer.u_merge.read_pointer

        def apply():
            pointer.value = (int(pointer.value) + delta) & POINTER_MASK

        return apply

    def offer_upset(self):
        offer = self.dut.u_sequencer.u_merge.offer

        def apply():
            offer.value = int(offer.value) ^ 1

        return apply

    def first_flag_upset(self):
        flags = self.dut.u_sequencer.u_merge.head_flags

        def apply():
            flags.value = int(flags.value) ^ FIRST_FLAG

        return apply

    def owed_upset(self, flip):
        owed = self.dut.u_sequencer.u_select.owed

        def apply():
            owed.value = int(owed.value) ^ flip

        return apply

    def slots(self, first, end, kind):
        """Count the slots of the x4 lanes between two cycles: good flits of `kind`, filler, bad."""
        blocks = [c for c, words in enumerate(self.words)
                  if all(lm.parse_block(words[lane]) for lane in range(lm.LANES))]
        assert blocks, "no alignment block on the lanes"
        before = [c for c in blocks if c <= first]
        phase = (before[-1] if before else blocks[0]) % lm.BLOCK_PERIOD
        length = lm.words_per_flit(4)
        counts = {"good": 0, "filler": 0, "bad": 0}
        for start in range(first, end - length):
            position = (start - phase) % lm.BLOCK_PERIOD
            if position == 0 or (position - 1) % length:
                continue
            slot = [[self.words[start + w][lane] ^ lm.keystream(lane)[position - 1 + w]
                     for w in range(length)] for lane in range(lm.LANES)]
            flit = lm.unstripe(slot, 4)
            if flit == bytes(lm.FLIT_BYTES):
                counts["filler"] += 1
                continue
            crc = int.from_bytes(flit[CRC_BYTE:FEC_BYTE], "little")
            good = (lm.fec_encode(flit[:FEC_BYTE] + bytes(lm.FLIT_BYTES - FEC_BYTE)) == flit
                    and crc == crc64_xz(flit[:CRC_BYTE]) and header_fields(flit)[1] == kind)
            counts["good" if good else "bad"] += 1
        return counts

    def framing_errors(self, first, end):
        """Beats taken between two cycles that are not in whole flits of eight.

        The flit in progress at either end of the window is left out."""
        errors = 0
        index = None
        started = False
        for cycle, is_first, is_last in self.takes:
            if not first <= cycle < end:
                continue
            started = started or is_first
            if not started:
                continue
            if is_first:
                if index is not None:
                    errors += 1
                index = 0
            elif index is None:
                errors += 1
                continue
            else:
                index += 1
            if is_last != (index == lm.BEATS - 1):
                errors += 1
            if is_last:
                index = None
        return errors if index is None or index < lm.BEATS else errors + 1


async def expect_clean(bench, cycles, kind=FLIT_IDLE):
    """Every x4 slot of the next `cycles` carries a whole, good flit."""
    first = bench.cycle
    await bench.run(cycles)
    end = bench.cycle - 4
    counts = bench.slots(first, end, kind)
    errors = bench.framing_errors(first, end)
    expected = (end - first) * 128 // lm.BLOCK_PERIOD
    assert errors == 0, f"{errors} beats out of frame, slots {counts}"
    assert counts["bad"] == 0 and counts["filler"] == 0, f"slots {counts}"
    assert counts["good"] >= expected - 2, f"only {counts['good']} of about {expected} slots used"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def read_pointer_ahead(dut):
    bench = Bench(dut)
    await bench.start()
    await bench.run(300)
    await expect_clean(bench, 600)
    await bench.step(upset=bench.pointer_upset(1))
    await bench.run(200)
    await expect_clean(bench, 2000)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def read_pointer_behind(dut):
    bench = Bench(dut)
    await bench.start()
    await bench.run(300)
    await bench.step(upset=bench.pointer_upset(-1))
    await bench.run(200)
    await expect_clean(bench, 2000)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def read_pointer_high_bit(dut):
    bench = Bench(dut)
    await bench.start()
    await bench.run(300)
    await bench.step(upset=bench.pointer_upset(8))
    await bench.run(3)
    await bench.retrain_sequence()
    await bench.run(200)
    await expect_clean(bench, 2000)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def read_pointer_at_x1(dut):
    bench = Bench(dut, WIDTH_X1)
    await bench.start()
    await bench.run(300)
    await bench.step(upset=bench.pointer_upset(3))
    await bench.run(400)
    # x1 slots are not decoded here, only the beat framing and the flit rate
    first = bench.cycle
    await bench.run(3000)
    firsts = sum(1 for cycle, is_first, _ in bench.takes if cycle >= first and is_first)
    assert bench.framing_errors(first, bench.cycle - 40) == 0
    assert firsts >= 3000 * 32 // lm.BLOCK_PERIOD - 2, f"{firsts} flits at x1"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def owed_count_upset(dut):
    bench = Bench(dut)
    await bench.start()
    await bench.run(300)
    await bench.step(upset=bench.owed_upset(0x10))
    await bench.run(200)
    await expect_clean(bench, 2000)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def offer_upsets(dut):
    # The registered offer flipped 1, 6, 11, 16 and 21 cycles after a first beat
    bench = Bench(dut)
    await bench.start()
    await bench.run(300)
    first = bench.cycle
    for offset in range(0, 24, 5):
        while not (bench.takes and bench.takes[-1][1] and bench.takes[-1][0] == bench.cycle - 1):
            await bench.step()
        await bench.run(offset)
        await bench.step(upset=bench.offer_upset())
        await bench.run(200)
    counts = bench.slots(first, bench.cycle - 4, FLIT_IDLE)
    assert counts["bad"] + counts["filler"] > 0, f"the upsets changed no slot: {counts}"
    await expect_clean(bench, 2000)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def first_flag_upsets(dut):
    bench = Bench(dut)
    await bench.start()
    await bench.run(300)
    first = bench.cycle
    for offset in range(0, 24, 5):
        while not (bench.takes and bench.takes[-1][1] and bench.takes[-1][0] == bench.cycle - 1):
            await bench.step()
        await bench.run(offset)
        await bench.step(upset=bench.first_flag_upset())
        await bench.run(200)
    counts = bench.slots(first, bench.cycle - 4, FLIT_IDLE)
    assert counts["bad"] + counts["filler"] > 0, f"the upsets changed no slot: {counts}"
    await expect_clean(bench, 2000)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def upset_then_retrain(dut):
    # The case of the tape-out review: the read pointer moves, then the link retrains
    bench = Bench(dut)
    await bench.start()
    await bench.run(300)
    await bench.step(upset=bench.pointer_upset(-1))
    await bench.run(3)
    await bench.retrain_sequence()
    await bench.run(200)
    await expect_clean(bench, 3000)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def retrain_mid_flit(dut):
    # Without an upset a retrain lets the flit on the lanes finish, then flushes the rest
    bench = Bench(dut)
    await bench.start()
    await bench.run(300)
    while not (bench.takes and bench.takes[-1][1] and bench.takes[-1][0] == bench.cycle - 1):
        await bench.step()
    await bench.step()
    start = bench.cycle
    await bench.retrain_sequence(filler=300, control=0)
    filler_takes = [t for t in bench.takes if t[0] >= start]
    assert len(filler_takes) == lm.BEATS - 2, f"{len(filler_takes)} beats taken after the retrain"
    assert filler_takes[-1][2] == 1, "the flit in progress did not finish"
    bench.mode = MODE_CONTROL
    await expect_clean(bench, 1500, FLIT_CONTROL)
    bench.mode = MODE_FLITS
    await bench.run(100)
    await expect_clean(bench, 1500)


RTL = [
    "um_pkg.sv",
    "lib/um_vote_reg.sv",
    "if/um_flit_if.sv",
    "if/um_retry_if.sv",
    "if/um_tx_lc_if.sv",
    "if/um_credit_if.sv",
    "if/um_tx_beat_if.sv",
    "if/um_link_status_if.sv",
    "sequencer/um_crc64_table_pkg.sv",
    "sequencer/um_crc64_pipe.sv",
    "sequencer/um_flit_select.sv",
    "sequencer/um_lc_merge.sv",
    "sequencer/um_sequencer.sv",
    "tx_lanes/um_scrambler.sv",
    "tx_lanes/um_block_crc8.sv",
    "tx_lanes/um_block_builder.sv",
    "tx_lanes/um_fec_encoder.sv",
    "tx_lanes/um_lane_distributor.sv",
    "tx_lanes/um_tx_lanes.sv",
]
# The bound checkers are left out, because the upsets break the handshake rules they assert
TESTBENCH = ["dv/tests/unit/sequencer/um_tx_path_tb.sv"]


def test_tx_upset():
    from cocotb_tools.runner import get_results

    results = run(
        name="tx_path_upset",
        toplevel="um_tx_path_tb",
        rtl=RTL,
        sources=TESTBENCH,
        testcase=["read_pointer_ahead", "read_pointer_behind", "read_pointer_high_bit",
                  "read_pointer_at_x1", "owed_count_upset", "offer_upsets", "first_flag_upsets",
                  "upset_then_retrain", "retrain_mid_flit"],
    )
    _, failures = get_results(results)
    assert failures == 0, f"{failures} upset cases failed"

