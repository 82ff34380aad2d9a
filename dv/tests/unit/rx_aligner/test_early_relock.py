"""The early pair of lanes dies and relocks at a skew of 12 to 16, with delivery on at once."""

import cocotb
import pytest

from test_rx_aligner import RTL, SOURCES, RxBench, bring_up, lm
from cocotb_run import run

WATCHDOG_US = 4000
MISS_LIMIT = 2
ALL_LANES = 0xF

# Named by the logical lanes of the early pair: wiring reversed, physical latencies, how they die
CASES = {
    "lanes_01_valid_low": (False, (0, 0, 13, 13), "valid"),
    "lanes_23_detect_low": (True, (0, 2, 16, 16), "detect"),
    "lanes_23_zero_words": (False, (12, 14, 0, 0), "zero"),
    "lanes_01_noise": (True, (16, 15, 1, 0), "noise"),
}


async def relock(dut, seed, case):
    reversed_wiring, skew, death = CASES[case]
    bench = RxBench(dut, seed, skew=skew, reversed_wiring=reversed_wiring)
    bench.miss_limit = MISS_LIMIT
    await bring_up(bench)
    bench.rx_enable = True
    await bench.run(400)

    early = min(skew)
    physical = [p for p in range(lm.LANES) if skew[p] - early < lm.LANES]
    assert len(physical) == 2, f"early lanes {physical}"
    mask = sum(1 << p for p in physical)
    logical = [bench.wire(p) for p in physical]

    # The lanes die while reception is on, and reception stops as the link falls back to lock
    died = bench.cycle
    bench.disturbances.append(died)
    if death == "valid":
        bench.valid = ALL_LANES & ~mask
    elif death == "detect":
        bench.detect = ALL_LANES & ~mask
    elif death == "zero":
        bench.tx.enable = ALL_LANES & ~sum(1 << lane for lane in logical)
    bench.rx_enable = False

    async def dead_step():
        if death == "noise":
            bench.errors[bench.cycle] = {p: bench.rng.getrandbits(64) for p in physical}
        await bench.step()

    while bench.status[0] & mask:
        await dead_step()
    for _ in range(bench.rng.randrange(1200, 2200) - (bench.cycle - died)):
        await dead_step()

    # They come back, relock on their second block, and reception starts with every lane good
    bench.valid = ALL_LANES
    bench.detect = ALL_LANES
    bench.tx.enable = ALL_LANES
    for _ in range(3 * lm.BLOCK_PERIOD):
        await bench.step()
        if bench.status[3] == ALL_LANES:
            break
    assert bench.status[3] == ALL_LANES, f"lanes {physical} did not relock"
    bench.rx_enable = True
    relocked = bench.cycle
    await bench.run(400)

    after = [beats for beats in bench.flits if beats[0][0] > relocked]
    assert len(after) > 40, f"only {len(after)} flits after the relock at {relocked}"
    bench.check_flits(expect_min=80)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def lanes_01_valid_low(dut):
    await relock(dut, 81, "lanes_01_valid_low")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def lanes_23_detect_low(dut):
    await relock(dut, 82, "lanes_23_detect_low")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def lanes_23_zero_words(dut):
    await relock(dut, 83, "lanes_23_zero_words")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def lanes_01_noise(dut):
    await relock(dut, 84, "lanes_01_noise")


# A failing assertion stops the simulator, so every case runs on its own
@pytest.mark.parametrize("case", list(CASES))
def test_early_relock(case):
    run(name="lanes_rx", toplevel="um_rx_aligner_tb", rtl=RTL, sources=SOURCES, testcase=case, shared=True)


if __name__ == "__main__":
    pytest.main([__file__])
