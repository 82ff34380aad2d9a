"""Transmit lanes into the receive aligner through a Python lane channel, beats in equal beats out."""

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
from test_rx_aligner import RTL as RX_RTL  # noqa: E402

WATCHDOG_US = 3000
MODE_FILLER, MODE_FLITS = 1, 3

RTL = sorted(
    set(RX_RTL)
    | {
        "if/um_tx_beat_if.sv",
        "tx_lanes/um_block_builder.sv",
        "tx_lanes/um_fec_encoder.sv",
        "tx_lanes/um_lane_distributor.sv",
        "tx_lanes/um_tx_lanes.sv",
    },
    key=lambda path: (path != "um_pkg.sv", not path.startswith("if/"), path),
)
SOURCES = [
    "dv/checkers/um_reset_seen.sv",
    "dv/checkers/um_tx_lanes_checker.sv",
    "dv/checkers/um_rx_aligner_checker.sv",
    "dv/tests/unit/rx_aligner/um_lanes_loopback_tb.sv",
]


async def loopback(dut, lanes, seed, skew, reversed_wiring):
    rng = random.Random(seed)
    dut.rst_n.value = 0
    Clock(dut.clk, 10, unit="ns").start()
    lines = [collections.deque([0] * 20) for _ in range(lm.LANES)]
    state = {"flit": lm.random_flit(rng), "beat": 0, "fire": False}
    sent = []
    received = []
    beats = []
    tx_words = [0] * lm.LANES
    config = {"mode": MODE_FILLER, "rx_enable": 0, "reset": True}

    async def step():
        await FallingEdge(dut.clk)
        if state["fire"]:
            if state["beat"] == 0:
                sent.append(state["flit"])
            state["beat"] += 1
            if state["beat"] == lm.BEATS:
                state["beat"] = 0
                state["flit"] = lm.random_flit(rng)
        data = 0
        for physical in range(lm.LANES):
            source = 3 - physical if reversed_wiring else physical
            lines[physical].append(tx_words[source])
            data |= lines[physical][-1 - skew[physical]] << (64 * physical)
            lines[physical].popleft()
        dut.rst_n.value = 0 if config["reset"] else 1
        dut.phy_rx_data.value = data
        dut.phy_rx_valid.value = 0xF
        dut.tx_mode.value = config["mode"]
        dut.width.value = lm.CODE_OF_COUNT[len(lanes)]
        dut.lane_map.value = sum(lane << (2 * slot) for slot, lane in enumerate(lanes))
        dut.rx_enable.value = config["rx_enable"]
        valid = config["mode"] == MODE_FLITS or state["beat"] > 0
        dut.beat_valid.value = int(valid)
        dut.beat_data.value = lm.beats_of(state["flit"])[state["beat"]]
        dut.beat_first.value = int(state["beat"] == 0)
        dut.beat_last.value = int(state["beat"] == lm.BEATS - 1)
        await ReadOnly()
        state["fire"] = bool(valid and int(dut.beat_ready.value) and not config["reset"])
        out = int(dut.phy_tx_data.value)
        for lane in range(lm.LANES):
            tx_words[lane] = (out >> (64 * lane)) & lm.WORD_MASK
        if int(dut.out_valid.value):
            beats.append(int(dut.out_data.value))
            if int(dut.out_last.value):
                assert len(beats) == lm.BEATS, f"{len(beats)} beats in a flit"
                received.append(lm.flit_of(beats))
                beats.clear()

    for _ in range(3):
        await step()
    config["reset"] = False
    for _ in range(2 * lm.BLOCK_PERIOD + 100):
        await step()
    assert int(dut.lane_locked.value) == 0xF, "receive lanes did not lock on the transmitter"
    # Slots before the first flit carry filler, which the receiver would frame as a zero flit
    config["mode"] = MODE_FLITS
    for _ in range(100):
        await step()
    config["rx_enable"] = 1
    for _ in range(lm.BLOCK_PERIOD + 200):
        await step()

    # Every received flit is the next flit sent, bit for bit, with reedsolo's check bytes
    assert len(received) >= lm.WORDS_PER_PERIOD // lm.words_per_flit(len(lanes)), f"{len(received)} flits"
    start = sent.index(next(f for f in sent if f[:250] == received[0][:250]))
    for offset, flit in enumerate(received):
        assert flit == lm.fec_encode(sent[start + offset]), f"flit {offset} differs"
    assert lm.check_codewords(received) == []


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def loopback_x4(dut):
    await loopback(dut, (0, 1, 2, 3), 31, (0, 7, 16, 3), False)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def loopback_x2(dut):
    await loopback(dut, (2, 3), 32, (12, 0, 5, 9), True)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def loopback_x1(dut):
    await loopback(dut, (1,), 33, (4, 16, 0, 2), False)


def test_lanes_loopback():
    run(name="lanes_loopback", toplevel="um_lanes_loopback_tb", rtl=RTL, sources=SOURCES)


if __name__ == "__main__":
    pytest.main([__file__])
