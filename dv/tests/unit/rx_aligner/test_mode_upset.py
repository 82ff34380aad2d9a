"""One wrong cycle of the lanes' copy of the mode and lane set, and of the aligner's setup copy."""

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
from model.crc import crc64_xz  # noqa: E402
from model.flit import CRC_BYTE, FEC_BYTE, check_flit  # noqa: E402
from test_lanes_loopback import RTL, SOURCES  # noqa: E402

WATCHDOG_US = 6000
MODE_FILLER, MODE_FLITS = 1, 3
SETTLE_CYCLES = 160
# A flit sent after an upset may have to wait for the slot after the next
MATCH_AHEAD = 2


def framed_flit(rng):
    """Random flit with its CRC, as the sequencer gives it, check bytes zero."""
    body = bytes(rng.getrandbits(8) for _ in range(CRC_BYTE))
    return body + crc64_xz(body).to_bytes(FEC_BYTE - CRC_BYTE, "little") + bytes(lm.FLIT_BYTES - FEC_BYTE)


class Loop:
    """Lanes looped into the aligner with a fixed skew, the beat source and a flit recorder."""

    def __init__(self, dut, lanes, seed, skew):
        self.dut = dut
        self.lanes = lanes
        self.rng = random.Random(seed)
        self.skew = skew
        self.lines = [collections.deque([0] * 20) for _ in range(lm.LANES)]
        self.flit = framed_flit(self.rng)
        self.beat = 0
        self.fire = False
        self.sent = []
        self.received = []
        self.beats = []
        self.tx_words = [0] * lm.LANES
        self.mode = MODE_FILLER
        self.rx_enable = 0
        self.reset = True
        self.cycle = 0
        self.watch_lock = False
        self.tx_boundary = None
        self.rx_boundary = None
        self.next_expected = None

    async def step(self, upset=None):
        dut = self.dut
        await FallingEdge(dut.clk)
        if upset is not None:
            handle, mask = upset
            handle.value = int(handle.value) ^ mask
        if self.fire:
            if self.beat == 0:
                self.sent.append(self.flit)
            self.beat += 1
            if self.beat == lm.BEATS:
                self.beat = 0
                self.flit = framed_flit(self.rng)
        data = 0
        for physical in range(lm.LANES):
            self.lines[physical].append(self.tx_words[physical])
            data |= self.lines[physical][-1 - self.skew[physical]] << (64 * physical)
            self.lines[physical].popleft()
        dut.rst_n.value = 0 if self.reset else 1
        dut.phy_rx_data.value = data
        dut.phy_rx_valid.value = 0xF
        dut.tx_mode.value = self.mode
        dut.width.value = lm.CODE_OF_COUNT[len(self.lanes)]
        dut.lane_map.value = sum(lane << (2 * slot) for slot, lane in enumerate(self.lanes))
        dut.rx_enable.value = self.rx_enable
        valid = self.mode == MODE_FLITS or self.beat > 0
        dut.beat_valid.value = int(valid)
        dut.beat_data.value = lm.beats_of(self.flit)[self.beat]
        dut.beat_first.value = int(self.beat == 0)
        dut.beat_last.value = int(self.beat == lm.BEATS - 1)
        await ReadOnly()
        self.fire = bool(valid and int(dut.beat_ready.value) and not self.reset)
        out = int(dut.phy_tx_data.value)
        for lane in range(lm.LANES):
            self.tx_words[lane] = (out >> (64 * lane)) & lm.WORD_MASK
        if int(dut.out_valid.value):
            if int(dut.out_first.value):
                self.beats.clear()
            self.beats.append(int(dut.out_data.value))
            if int(dut.out_last.value):
                assert len(self.beats) == lm.BEATS, f"{len(self.beats)} beats in a flit"
                self.received.append(lm.flit_of(self.beats))
        if self.watch_lock:
            assert int(dut.lane_locked.value) == 0xF, f"cycle {self.cycle}: lane lock lost"
        if int(dut.u_tx_lanes.slot_boundary.value):
            self.tx_boundary = (self.cycle, int(dut.u_tx_lanes.position.value))
        if int(dut.u_rx_aligner.u_rx_gearbox.boundary.value):
            self.rx_boundary = (self.cycle, int(dut.u_rx_aligner.aligned_position.value))
        self.cycle += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def bring_up(self):
        Clock(self.dut.clk, 10, unit="ns").start()
        self.dut.rst_n.value = 0
        await self.run(3)
        self.reset = False
        await self.run(2 * lm.BLOCK_PERIOD + 100)
        assert int(self.dut.lane_locked.value) == 0xF, "receive lanes did not lock"
        self.mode = MODE_FLITS
        await self.run(100)
        self.rx_enable = 1
        await self.run(200)
        self.watch_lock = True
        self.received.clear()
        await self.run(50)
        first = self.received[0]
        self.next_expected = next(i for i, flit in enumerate(self.sent) if lm.fec_encode(flit) == first)
        self.received = self.received[1:]
        self.tally()

    async def upset_at(self, boundary, offset, handle, mask, phase=None):
        """Invert `mask` in `handle` for the cycle `offset` cycles from the next slot boundary,
        optionally one whose position is `phase` modulo the x1 flit length.

        The copies are loaded at every edge, so the inverted value is seen at exactly one edge."""
        length = lm.words_per_flit(len(self.lanes))
        while True:
            await self.step()
            mark = getattr(self, boundary)
            if mark is None or mark[0] != self.cycle - 1:
                continue
            # keep the upset and the flits around it clear of an alignment block
            if not 2 * length < mark[1] < 1024 - 3 * length:
                continue
            if phase is None or (mark[1] + length) % lm.words_per_flit(1) == phase:
                break
        for _ in range(length + offset - 1):
            await self.step()
        await self.step(upset=(handle, mask))
        await self.run(SETTLE_CYCLES)
        return self.tally()

    def tally(self):
        """Match the flits received since the last tally against those sent, in order.

        Returns (received slots that fail the FEC or CRC, sent flits never received). A received
        flit that passes both must be the next flit sent."""
        bad = lost = 0
        for flit in self.received:
            expected = [lm.fec_encode(self.sent[self.next_expected + k]) for k in range(MATCH_AHEAD + 1)
                        if self.next_expected + k < len(self.sent)]
            if flit in expected:
                skipped = expected.index(flit)
                lost += skipped
                self.next_expected += skipped + 1
                continue
            judgement = check_flit(flit)
            assert not judgement.good, "a flit that was not sent passes the FEC and CRC"
            bad += 1
        self.received = []
        return bad, lost


def transmit_copies(dut):
    """(name, handle, mask) of every bit of the lanes' registered mode and lane set."""
    top = dut.u_tx_lanes
    cases = [("sampled_flit_mode", top.sampled_flit_mode, 1)]
    cases += [(f"sampled_width[{bit}]", top.sampled_width, 1 << bit) for bit in range(2)]
    cases += [(f"sampled_active[{bit}]", top.sampled_active, 1 << bit) for bit in range(lm.LANES)]
    cases += [(f"sampled_source[{bit}]", top.sampled_source, 1 << bit) for bit in range(2 * lm.LANES)]
    return cases


async def transmit_upsets(dut, lanes, seed, skew):
    loop = Loop(dut, lanes, seed, skew)
    await loop.bring_up()
    length = lm.words_per_flit(len(lanes))
    worst = {}
    for name, handle, mask in transmit_copies(dut):
        for offset in (-1, 0, 1, length // 2):
            bad, lost = await loop.upset_at("tx_boundary", offset, handle, mask)
            case = f"x{len(lanes)} {name} at slot offset {offset}"
            dut._log.info(f"{case}: {bad} bad slots, {lost} flits lost")
            assert lost <= 1, f"{case}: {lost} flits lost"
            # Only the flit of the slot start that read the wrong copy is misstriped or delayed
            if offset != 0:
                assert (bad, lost) == (0, 0), f"{case}: {bad} bad slots, {lost} lost"
            assert bad <= lm.words_per_flit(1) // length, f"{case}: {bad} bad slots"
            worst[name] = max(worst.get(name, (0, 0)), (bad, lost))
    # A wrong width starts a slot only where its own flit length fits, so try every phase
    for name, handle, mask in transmit_copies(dut)[1:3]:
        for phase in range(0, lm.words_per_flit(1), length):
            bad, lost = await loop.upset_at("tx_boundary", 0, handle, mask, phase)
            case = f"x{len(lanes)} {name} at a slot start of phase {phase}"
            dut._log.info(f"{case}: {bad} bad slots, {lost} flits lost")
            assert lost <= 1, f"{case}: {lost} flits lost"
            assert bad <= lm.words_per_flit(1) // length, f"{case}: {bad} bad slots"
            worst[name] = max(worst.get(name, (0, 0)), (bad, lost))
    dut._log.info(f"x{len(lanes)} worst (bad slots, lost) per copy: {worst}")

    # An empty mask writes the copy back unchanged
    bad, lost = await loop.upset_at("tx_boundary", 0, dut.u_tx_lanes.sampled_flit_mode, 0)
    assert (bad, lost) == (0, 0), "flits lost without an upset"


async def receive_upsets(dut, lanes, seed, skew):
    loop = Loop(dut, lanes, seed, skew)
    await loop.bring_up()
    length = lm.words_per_flit(len(lanes))
    setup = dut.u_rx_aligner.last_setup
    width = len(setup)
    # delay of physical lane 0, reversed, a lane number and a width bit of the lane set
    bits = {"delay": 0, "reversed": 20, "lane": 21, "width": width - 1}
    for name, bit in bits.items():
        for offset in (-3, -1, 0, length // 2):
            bad, lost = await loop.upset_at("rx_boundary", offset, setup, 1 << bit)
            case = f"x{len(lanes)} last_setup {name} at slot offset {offset}"
            dut._log.info(f"{case}: {bad} bad slots, {lost} flits lost")
            assert bad == 0, f"{case}: {bad} bad slots"
            assert lost <= 1, f"{case}: {lost} flits lost"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def transmit_copy_x4(dut):
    await transmit_upsets(dut, (0, 1, 2, 3), 51, (0, 7, 16, 3))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def transmit_copy_x2(dut):
    await transmit_upsets(dut, (2, 3), 52, (12, 0, 5, 9))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def transmit_copy_x1(dut):
    await transmit_upsets(dut, (1,), 53, (4, 16, 0, 2))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def receive_setup_copy_x4(dut):
    await receive_upsets(dut, (0, 1, 2, 3), 54, (0, 7, 16, 3))


def test_mode_upset():
    run(name="lanes_mode_upset", toplevel="um_lanes_loopback_tb", rtl=RTL, sources=SOURCES, shared=True)


if __name__ == "__main__":
    pytest.main([__file__])
