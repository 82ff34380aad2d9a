"""Receive lane aligner driven by the lane model: lock, order, deskew, errors and framing."""

import collections
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "tx_lanes"))
import lane_model as lm  # noqa: E402
from cocotb_run import run  # noqa: E402

WATCHDOG_US = 3000
LAST_WORD_TO_BEAT = 3

RTL = [
    "um_pkg.sv",
    "if/um_rx_beat_if.sv",
    "if/um_lane_status_if.sv",
    "if/um_link_status_if.sv",
    "tx_lanes/um_scrambler.sv",
    "tx_lanes/um_block_crc8.sv",
    "rx_aligner/um_lane_lock.sv",
    "rx_aligner/um_deskew.sv",
    "rx_aligner/um_rx_gearbox.sv",
    "rx_aligner/um_param_capture.sv",
    "rx_aligner/um_rx_aligner.sv",
]
SOURCES = [
    "dv/checkers/um_reset_seen.sv",
    "dv/checkers/um_rx_aligner_checker.sv",
    "dv/tests/unit/rx_aligner/um_rx_aligner_tb.sv",
]


def map_value(lanes):
    value = 0
    for slot, lane in enumerate(lanes):
        value |= lane << (2 * slot)
    return value


class RxBench:
    """Lane model transmitter, a channel with per-lane skew, errors and drops, and a monitor."""

    def __init__(self, dut, seed, skew=(0, 0, 0, 0), reversed_wiring=False, param=0x2ABCD):
        self.dut = dut
        self.rng = random.Random(seed)
        self.tx = lm.LaneTransmitter(self.rng, param=param, block_offset=self.rng.randrange(lm.BLOCK_PERIOD))
        self.skew = list(skew)
        self.reversed_wiring = reversed_wiring
        self.lines = [collections.deque([0] * 20) for _ in range(lm.LANES)]
        self.cycle = 0
        self.reset = True
        self.rx_lanes = [0, 1, 2, 3]
        self.rx_enable = False
        self.miss_limit = 4
        self.valid = 0xF
        self.detect = 0xF
        # cycle -> {rx physical lane: xor mask}
        self.errors = {}
        self.tx_last_word = {}
        self.beats = []
        self.flits = []
        self.params = []
        self.block_errors = []
        self.status = None
        # cycles at which a lane was lost: the flit in flight then is delivered whole but torn
        self.disturbances = []

    def wire(self, physical):
        return 3 - physical if self.reversed_wiring else physical

    def latency(self, physical):
        return self.skew[physical]

    async def start(self):
        # reset low by the first rising edge
        self.dut.rst_n.value = 0
        Clock(self.dut.clk, 10, unit="ns").start()
        await self.run(3)
        self.reset = False

    def set_width(self, lanes):
        """Transmitter and receiver both move to the lane set (logical lane numbers)."""
        self.tx.width = len(lanes)
        self.tx.lanes = list(lanes) + [lane for lane in range(lm.LANES) if lane not in lanes]
        self.rx_lanes = list(lanes)

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        words, _ = self.tx.step()
        for record in self.tx.sent:
            if record[1] == self.tx.cycle - 1:
                self.tx_last_word[id(record)] = record
        data = 0
        for physical in range(lm.LANES):
            line = self.lines[physical]
            line.append(words[self.wire(physical)])
            word = line[-1 - self.skew[physical]]
            line.popleft()
            word ^= self.errors.get(self.cycle, {}).get(physical, 0)
            data |= word << (64 * physical)
        dut.rst_n.value = 0 if self.reset else 1
        dut.phy_rx_data.value = data
        dut.phy_rx_valid.value = self.valid
        dut.signal_detect.value = self.detect
        dut.rx_width.value = lm.CODE_OF_COUNT[len(self.rx_lanes)]
        dut.rx_lane_map.value = map_value(self.rx_lanes)
        dut.rx_enable.value = int(self.rx_enable)
        dut.lock_miss_limit.value = self.miss_limit
        await ReadOnly()
        if not self.reset:
            if int(dut.beat_valid.value):
                self.beats.append((self.cycle, int(dut.beat_data.value), int(dut.beat_first.value), int(dut.beat_last.value)))
                if self.beats[-1][3]:
                    self.flits.append(self.beats[-8:])
            if int(dut.param_valid.value):
                self.params.append((self.cycle, int(dut.param.value)))
            errors = int(dut.block_error.value)
            assert errors == int(dut.event_block_error.value), "events and lane status disagree"
            if errors:
                self.block_errors.append((self.cycle, errors))
        self.status = (
            int(dut.lane_locked.value),
            int(dut.lane_number.value),
            int(dut.reversed.value),
            int(dut.lane_good.value),
        )
        self.cycle += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def lane_numbers(self):
        return [(self.status[1] >> (2 * p)) & 3 for p in range(lm.LANES)]

    def check_flits(self, expect_min):
        """Delivered flits equal consecutive transmitted flits, bit for bit, within the latency."""
        sent = {record[0][:250]: (index, record) for index, record in enumerate(self.tx.sent)}
        previous = None
        checked = 0
        for beats in self.flits:
            assert [b[2] for b in beats] == [1, 0, 0, 0, 0, 0, 0, 0], "first flag not on beat 0"
            assert [b[3] for b in beats] == [0] * 7 + [1], "last flag not on beat 7"
            flit = lm.flit_of([b[1] for b in beats])
            end = beats[-1][0]
            if any(d - 8 <= end <= d + 60 for d in self.disturbances):
                previous = None
                continue
            assert flit[:250] in sent, f"flit delivered at {end} was never sent"
            index, record = sent[flit[:250]]
            assert flit == record[0], f"flit delivered at {end} differs"
            if previous is not None and beats[0][0] - previous[1] < 40:
                assert index == previous[0] + 1, f"flit {previous[0] + 1} skipped"
            arrival = record[1] + max(self.latency(p) for p in range(lm.LANES) if self.wire(p) in record[2])
            assert end - arrival <= LAST_WORD_TO_BEAT, f"flit {index}: last beat {end - arrival} cycles after its last word"
            previous = (index, end)
            checked += 1
        assert checked >= expect_min, f"only {checked} flits delivered and checked"


async def change_width(bench, lanes):
    """Width change as in a retrain: receive off, both ends move at a block, receive on."""
    while bench.tx.position() != lm.BLOCK_PERIOD - 40:
        await bench.step()
    bench.rx_enable = False
    while bench.tx.position() != 0:
        await bench.step()
    bench.set_width(lanes)
    await bench.run(40)
    bench.rx_enable = True


async def bring_up(bench, lanes=(0, 1, 2, 3)):
    await bench.start()
    bench.set_width(lanes)
    await bench.run(2 * lm.BLOCK_PERIOD + 40)
    locked = bench.status[0]
    assert locked == 0xF, f"lanes locked {locked:04b} after two block periods"
    expected = [bench.wire(p) for p in range(lm.LANES)]
    assert bench.lane_numbers() == expected, f"lane numbers {bench.lane_numbers()}, wiring {expected}"
    assert bench.status[2] == int(bench.reversed_wiring), "order not detected"
    assert bench.status[3] == 0xF, f"lane_good {bench.status[3]:04b}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def widths_with_skew(dut):
    bench = RxBench(dut, 21, skew=(3, 16, 0, 9))
    await bring_up(bench)
    assert not bench.beats, "beats delivered without rx_enable"
    bench.rx_enable = True
    await bench.run(600)
    for lanes in ((0, 1), (2, 3), (0,), (3,)):
        await change_width(bench, lanes)
        await bench.run(500)
    bench.check_flits(expect_min=150)
    # One parameter block per period, from logical lane 0
    assert len(bench.params) >= 4, f"{len(bench.params)} parameter blocks"
    for (first, value), (second, _) in zip(bench.params, bench.params[1:]):
        assert second - first == lm.BLOCK_PERIOD, "parameter blocks not once per period"
        assert value == 0x2ABCD, f"parameter {value:x}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reversed_order(dut):
    bench = RxBench(dut, 22, skew=(5, 0, 12, 7), reversed_wiring=True, param=0x1357)
    await bring_up(bench)
    bench.rx_enable = True
    await bench.run(500)
    for lanes in ((2, 3), (1,)):
        await change_width(bench, lanes)
        await bench.run(500)
    bench.check_flits(expect_min=80)
    assert bench.params and bench.params[-1][1] == 0x1357


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_skews(dut):
    bench = RxBench(dut, 23)
    bench.skew = [bench.rng.randrange(17) for _ in range(lm.LANES)]
    bench.skew[bench.rng.randrange(4)] = 0
    bench.skew[bench.rng.randrange(4)] = 16
    await bring_up(bench)
    bench.rx_enable = True
    await bench.run(700)
    bench.check_flits(expect_min=70)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def block_errors_and_lock_loss(dut):
    bench = RxBench(dut, 24, skew=(0, 2, 4, 6), reversed_wiring=True)
    bench.miss_limit = 3
    await bring_up(bench)
    bench.rx_enable = True

    async def to_block(physical):
        # next cycle at which the block reaches the receiver on this lane
        while bench.tx.position() != bench.skew[physical]:
            await bench.step()
        return bench.cycle + 0

    # One bit error in a block of physical lane 1 (logical 2): one miss, still locked
    await to_block(1)
    bench.errors[bench.cycle] = {1: 1 << 40}
    await bench.run(20)
    assert bench.block_errors and bench.block_errors[-1][1] == 0b0100, f"block errors {bench.block_errors}"
    assert bench.status[0] == 0xF
    # A good block clears the miss count
    await bench.run(lm.BLOCK_PERIOD)
    # Two misses in a row stay locked, the third unlocks
    for miss in range(3):
        await bench.run(900)
        await to_block(1)
        bench.errors[bench.cycle] = {1: 1 << bench.rng.randrange(64)}
        if miss == 2:
            bench.disturbances.append(bench.cycle)
        await bench.run(20)
        expected_locked = 0xF if miss < 2 else 0xD
        assert bench.status[0] == expected_locked, f"miss {miss + 1}: locked {bench.status[0]:04b}"
    assert len(bench.block_errors) == 4 and all(e == 0b0100 for _, e in bench.block_errors)
    assert bench.status[3] == 0b1011, f"lane_good {bench.status[3]:04b}"
    # The lane locks again on its next two blocks
    await bench.run(2 * lm.BLOCK_PERIOD + 20)
    assert bench.status[0] == 0xF and bench.status[3] == 0xF
    bench.check_flits(expect_min=100)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def lanes_drop(dut):
    bench = RxBench(dut, 25, skew=(1, 1, 1, 1))
    await bring_up(bench)
    bench.rx_enable = True
    await bench.run(300)
    bench.detect = 0b1101
    bench.disturbances.append(bench.cycle)
    await bench.run(4)
    assert bench.status[0] == 0b1101, "signal detect low did not unlock at once"
    assert bench.status[3] == 0b1101
    bench.detect = 0xF
    bench.valid = 0b0111
    bench.disturbances.append(bench.cycle)
    await bench.run(4)
    assert bench.status[0] == 0b0101, "rx valid low did not unlock at once"
    # The flit in flight when the lane dropped is still delivered whole
    await bench.run(12)
    count = len(bench.flits)
    await bench.run(200)
    assert len(bench.flits) == count, "flits delivered at x4 with a lane down"
    # Move to the lanes that are still good
    await change_width(bench, (0,))
    await bench.run(300)
    assert len(bench.flits) > count
    bench.valid = 0xF
    await bench.run(2 * lm.BLOCK_PERIOD + 20)
    assert bench.status[0] == 0xF
    # Flits cut by the drop are never delivered in part (checked by the framing assertions)
    bench.check_flits(expect_min=40)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def skew_beyond_limit(dut):
    bench = RxBench(dut, 26, skew=(0, 0, 20, 0))
    await bench.start()
    bench.set_width((0, 1))
    await bench.run(2 * lm.BLOCK_PERIOD + 40)
    assert bench.status[0] == 0xF
    assert bench.status[3] == 0b1011, f"lane_good {bench.status[3]:04b} with lane 2 late by 20"
    bench.rx_enable = True
    await bench.run(lm.BLOCK_PERIOD + 400)
    bench.check_flits(expect_min=30)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_under_traffic(dut):
    bench = RxBench(dut, 27, skew=(2, 0, 3, 1))
    await bring_up(bench)
    bench.rx_enable = True
    await bench.run(300)
    while not bench.beats or bench.beats[-1][2] != 1:
        await bench.step()
    bench.reset = True
    await bench.run(3)
    bench.reset = False
    delivered = len(bench.flits)
    partial = len(bench.beats)
    await bench.step()
    assert bench.status[0] == 0 and not bench.beats[partial:], "state survived the reset"
    await bench.run(2 * lm.BLOCK_PERIOD + 400)
    assert len(bench.flits) > delivered + 30
    # The flit cut by the reset is dropped from the beat log before checking
    bench.flits = [f for f in bench.flits if f[0][0] > bench.flits[delivered - 1][-1][0]] if delivered else bench.flits
    bench.check_flits(expect_min=30)


def test_rx_aligner():
    run(name="lanes_rx", toplevel="um_rx_aligner_tb", rtl=RTL, sources=SOURCES, shared=True)


if __name__ == "__main__":
    pytest.main([__file__])
