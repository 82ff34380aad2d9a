"""A locked lane outside the active set that loses or gains lock while flits flow."""

import cocotb
import pytest

from test_rx_aligner import RTL, SOURCES, RxBench, lm
from cocotb_run import run

WATCHDOG_US = 3000
ACTIVE = (0, 1)
UNUSED_LANE = 2
# Lane 3 is never sent, as with a far end whose lane mask is 0x7
SENT_LANES = 0b0111
MISS_LIMIT = 2
# Flits whose words arrive this close to a change of rx_enable are not counted
MARGIN = 60


def lane_bit(lane):
    return 1 << lane


class UnusedLaneBench(RxBench):
    """x2 on lanes 0-1, with the unused lane 2 running `lead` cycles ahead of them."""

    def __init__(self, dut, seed, lead):
        super().__init__(dut, seed, skew=(lead, lead, 0, lead))
        self.miss_limit = MISS_LIMIT
        self.tx.enable = SENT_LANES
        self.set_width(ACTIVE)
        self.enabled_at = None

    async def bring_up(self):
        await self.start()
        await self.run(2 * lm.BLOCK_PERIOD + 40)
        expected = self.tx.enable & SENT_LANES
        assert self.status[0] == expected, f"lanes locked {self.status[0]:04b}, expected {expected:04b}"
        self.rx_enable = True
        self.enabled_at = self.cycle

    def missing(self):
        """Flits sent on the active lanes since reception started and never delivered."""
        delivered = {lm.flit_of([beat[1] for beat in beats]) for beats in self.flits}
        latest = max(self.latency(p) for p in ACTIVE)
        first = self.enabled_at + MARGIN
        last = self.cycle - MARGIN
        return [(index, record[1] + latest) for index, record in enumerate(self.tx.sent)
                if first <= record[1] + latest <= last and record[0] not in delivered]


async def watch_lock(bench, locked, limit):
    """Run until the unused lane reads `locked`, and return that cycle."""
    for _ in range(limit):
        await bench.step()
        if bool(bench.status[0] & lane_bit(UNUSED_LANE)) == locked:
            return bench.cycle
    raise AssertionError(f"lane {UNUSED_LANE} still {'un' if locked else ''}locked after {limit} cycles")


async def bring_up_and_run(bench):
    await bench.bring_up()
    await bench.run(400)
    assert len(bench.flits) > 15, f"only {len(bench.flits)} flits delivered at x2"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@cocotb.parametrize(lead=[2, 3, 4])
async def unused_lane_unlocks(dut, lead):
    """The far end idles lane 2 and this side's lane 2 unlocks after its missed blocks.

    The flit slot that starts right after the block of the active lanes falls in the cycles just
    after the unlock for every lead of 2 to 4, and every flit must still be delivered."""
    bench = UnusedLaneBench(dut, 60 + lead, lead)
    await bring_up_and_run(bench)
    bench.tx.enable = SENT_LANES & ~lane_bit(UNUSED_LANE)
    unlocked = await watch_lock(bench, False, (MISS_LIMIT + 1) * lm.BLOCK_PERIOD)
    await bench.run(300)
    missing = bench.missing()
    assert not missing, (f"lead {lead}: lane {UNUSED_LANE} unlocked at {unlocked}, "
                         f"flits (index, last word) {missing} not delivered")
    bench.check_flits(expect_min=100)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@cocotb.parametrize(lead=[2, 3, 4])
async def unused_lane_locks(dut, lead):
    """Lane 2 comes up and locks under traffic at x2 on lanes 0-1, and every flit is delivered."""
    bench = UnusedLaneBench(dut, 70 + lead, lead)
    bench.tx.enable = SENT_LANES & ~lane_bit(UNUSED_LANE)
    await bring_up_and_run(bench)
    bench.tx.enable = SENT_LANES
    locked = await watch_lock(bench, True, 3 * lm.BLOCK_PERIOD)
    await bench.run(300)
    missing = bench.missing()
    assert not missing, (f"lead {lead}: lane {UNUSED_LANE} locked at {locked}, "
                         f"flits (index, last word) {missing} not delivered")
    bench.check_flits(expect_min=100)


def test_unused_lane():
    run(name="lanes_rx", toplevel="um_rx_aligner_tb", rtl=RTL, sources=SOURCES, shared=True)


if __name__ == "__main__":
    pytest.main([__file__])
