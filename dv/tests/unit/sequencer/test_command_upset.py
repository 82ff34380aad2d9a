"""One wrong cycle of the sequencer's copies of the mode, the width and retrain."""

import cocotb

from cocotb_run import run
from sequencer_model import FLIT_IDLE
from test_tx_upset import (
    MODE_CONTROL,
    MODE_FILLER,
    MODE_FLITS,
    RTL,
    TESTBENCH,
    WATCHDOG_US,
    WIDTH_X1,
    WIDTH_X4,
    Bench,
    expect_clean,
)
# test_tx_upset puts the lane model on the path
import lane_model as lm  # noqa: E402

WIDTH_X2 = 2
PACE = {WIDTH_X4: 1, WIDTH_X2: 2, WIDTH_X1: 4}
SETTLE = 150
COPIES = 3


class Upsets(Bench):
    def __init__(self, dut, width=WIDTH_X4):
        super().__init__(dut, width)
        self.overfull = []

    async def step(self, upset=None):
        await super().step(upset)
        if int(self.dut.u_sequencer.u_merge.overfull.value):
            self.overfull.append(self.cycle - 1)

    def flip(self, path, bit):
        handle = self.dut.u_sequencer
        for name in path.split("."):
            handle = getattr(handle, name)

        def apply():
            handle.value = int(handle.value) ^ (1 << bit)

        return apply

    async def after_first_take(self):
        while not (self.takes and self.takes[-1][1] and self.takes[-1][0] == self.cycle - 1):
            await self.step()

    def cost(self, first, end):
        """Slots lost and beats out of frame between two cycles. Only x4 slots are decoded,
        at x2 and x1 the flit rate is counted."""
        errors = self.framing_errors(first, end)
        if self.width == WIDTH_X4:
            counts = self.slots(first, end, FLIT_IDLE)
            return counts["bad"] + counts["filler"], errors
        pace = PACE[self.width]
        firsts = sum(1 for cycle, is_first, _ in self.takes if first <= cycle < end and is_first)
        expected = (end - first) * 128 // (lm.BLOCK_PERIOD * pace)
        return max(expected - firsts, 0), errors

    async def expect_rate(self, cycles):
        first = self.cycle
        await self.run(cycles)
        lost, errors = self.cost(first, self.cycle - 40)
        assert errors == 0 and lost <= 1, f"{lost} slots lost, {errors} beats out of frame"


async def sweep(dut, width, targets, slots_allowed, frame_errors_allowed):
    """Flip every bit of each target once at each cycle of a slot, counted from a first beat."""
    bench = Upsets(dut, width)
    await bench.start()
    await bench.run(300)
    failures = []
    worst = 0
    for path, bits in targets:
        for bit in bits:
            for offset in range(lm.BEATS * PACE[width]):
                await bench.after_first_take()
                await bench.run(offset)
                first = bench.cycle - 20
                overfull = len(bench.overfull)
                await bench.step(upset=bench.flip(path, bit))
                await bench.run(SETTLE)
                lost, errors = bench.cost(first, bench.cycle - 40)
                worst = max(worst, lost)
                if (lost > slots_allowed or errors > frame_errors_allowed
                        or len(bench.overfull) > overfull):
                    failures.append(f"{path} bit {bit} offset {offset}: {lost} slots lost, "
                                    f"{errors} beats out of frame, "
                                    f"{len(bench.overfull) - overfull} overfull cycles")
    for failure in failures:
        dut._log.error(failure)
    assert not failures, f"{len(failures)} upsets cost more than allowed"
    if width == WIDTH_X4:
        await bench.run(200)
        await expect_clean(bench, 2000)
    else:
        await bench.expect_rate(3000)
    return worst


def copies(register, bits):
    return [(f"{register}.copy{copy}_q", bits) for copy in range(COPIES)]


async def commands_copy_flipped(dut, width):
    # A flipped copy of the mode or the width must change nothing at all
    targets = copies("u_mode_seen", (0, 1)) + copies("u_width_seen", (0, 1))
    await sweep(dut, width, targets, 0, 0)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def commands_copy_flipped_x4(dut):
    await commands_copy_flipped(dut, WIDTH_X4)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def commands_copy_flipped_x2(dut):
    await commands_copy_flipped(dut, WIDTH_X2)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def commands_copy_flipped_x1(dut):
    await commands_copy_flipped(dut, WIDTH_X1)


async def retrain_flipped(dut, width):
    # A false retrain flushes the output buffer, which costs at most one slot and may cut
    # the flit on the lanes short, but never overfills the buffer
    worst = await sweep(dut, width, [("retrain_seen", (0,))], 1, 1)
    assert worst == 1, "no false retrain cost a slot"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def retrain_flipped_x4(dut):
    await retrain_flipped(dut, WIDTH_X4)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def retrain_flipped_x2(dut):
    await retrain_flipped(dut, WIDTH_X2)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def retrain_flipped_x1(dut):
    await retrain_flipped(dut, WIDTH_X1)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def around_retrain(dut):
    """Upsets at the edges of a retrain, at four cycles of a slot.

    The retrain itself is lost, or one copy of the mode is flipped as FLITS ends and as it
    starts again. Training then runs, and the link must come back clean."""
    bench = Upsets(dut)
    await bench.start()
    await bench.run(300)
    cases = [("retrain_seen", 0, "pulse")]
    cases += [(f"u_mode_seen.copy{copy}_q", bit, edge) for copy in range(COPIES) for bit in (0, 1)
              for edge in ("leave", "enter")]
    for offset in (0, 3, 5, 7):
        for path, bit, edge in cases:
            await bench.after_first_take()
            await bench.run(offset)
            bench.mode = MODE_FILLER
            bench.retrain = 1
            await bench.step(upset=bench.flip(path, bit) if edge == "leave" else None)
            bench.retrain = 0
            await bench.step(upset=bench.flip(path, bit) if edge == "pulse" else None)
            await bench.run(300)
            bench.mode = MODE_CONTROL
            await bench.run(400)
            bench.mode = MODE_FLITS
            await bench.step(upset=bench.flip(path, bit) if edge == "enter" else None)
            await bench.run(200)
            overfull = len(bench.overfull)
            await expect_clean(bench, 600)
            assert len(bench.overfull) == overfull, f"{path} {edge} at offset {offset} overfilled"
    assert not bench.overfull, f"output buffer overfull at cycles {bench.overfull}"


def test_command_upset():
    from cocotb_tools.runner import get_results

    results = run(
        name="tx_path_upset",
        toplevel="um_tx_path_tb",
        rtl=RTL,
        sources=TESTBENCH,
        testcase=["commands_copy_flipped_x4", "commands_copy_flipped_x2", "commands_copy_flipped_x1",
                  "retrain_flipped_x4", "retrain_flipped_x2", "retrain_flipped_x1",
                  "around_retrain"],
    )
    _, failures = get_results(results)
    assert failures == 0, f"{failures} upset cases failed"
