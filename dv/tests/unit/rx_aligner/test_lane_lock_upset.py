"""Lane lock recovery from an upset into its spare state code."""

import cocotb
import pytest
from cocotb.triggers import Timer

from test_rx_aligner import RTL, SOURCES, RxBench, bring_up, lm
from cocotb_run import run

WATCHDOG_US = 3000
SPARE_STATE = 3
UPSET_LANE = 1
# search, a candidate block and the block that confirms it, plus the three-cycle settling
RELOCK_CYCLES = 2 * lm.BLOCK_PERIOD + 40


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def spare_state_relocks(dut):
    """Lane 1's state is knocked into the spare code under traffic at x4.

    The lane drops out of the lock at once and must lock again on its own blocks. Reception is
    off meanwhile, as in the retrain that the lost lane starts, and afterwards flits flow at x4
    as before.
    """
    bench = RxBench(dut, 41, skew=(2, 0, 7, 4))
    await bring_up(bench)
    bench.rx_enable = True
    await bench.run(600)
    before = len(bench.flits)
    assert before > 50, f"only {before} flits before the upset"

    await Timer(1, unit="ns")
    dut.u_rx_aligner.g_lane[UPSET_LANE].u_lane_lock.state.value = SPARE_STATE
    upset_cycle = bench.cycle
    bench.disturbances.append(upset_cycle)
    await bench.run(2)
    assert not (bench.status[0] >> UPSET_LANE) & 1, "the lane reads locked in the spare state"
    bench.rx_enable = False

    await bench.run(RELOCK_CYCLES)
    locked = bench.status[0]
    assert locked == 0xF, f"lanes locked {locked:04b} two block periods after the upset"
    assert bench.status[3] == 0xF, f"lane_good {bench.status[3]:04b} after the relock"
    bench.rx_enable = True

    await bench.run(400)
    recovered = [flit for flit in bench.flits[before:] if flit[0][0] > upset_cycle + RELOCK_CYCLES]
    assert len(recovered) > 40, f"only {len(recovered)} flits after the relock"
    bench.check_flits(expect_min=before + 40)


def test_lane_lock_upset():
    run(name="lanes_rx", toplevel="um_rx_aligner_tb", rtl=RTL, sources=SOURCES, shared=True)


if __name__ == "__main__":
    pytest.main([__file__])
