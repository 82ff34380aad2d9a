"""An upset in the retry RAM must not reach the far end as a flit with a good CRC."""

import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from cocotb_run import run

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "sequencer"))
from sequencer_model import (  # noqa: E402
    CRC_BYTE,
    FEC_BYTE,
    FLIT_PAYLOAD,
    crc64_xz,
    header_fields,
    join_beats,
    packer_flit,
    split_beats,
)

LC_NAK = 2
BEAT_BITS = 256
WATCHDOG_US = 500


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.sent = []
        self.beats = []
        self.offer = None
        self.offer_index = 0
        self.lc = None

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.flit_valid.value = 0
        dut.flit_data.value = 0
        dut.flit_last.value = 0
        dut.lc_valid.value = 0
        dut.lc_kind.value = 0
        dut.lc_seq.value = 0
        dut.beat_ready.value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk, 10, unit="ns").start()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        if self.offer is not None:
            beats = split_beats(self.offer)
            dut.flit_valid.value = 1
            dut.flit_data.value = beats[self.offer_index]
            dut.flit_last.value = int(self.offer_index == len(beats) - 1)
        else:
            dut.flit_valid.value = 0
        if self.lc is not None:
            dut.lc_valid.value = 1
            dut.lc_kind.value, dut.lc_seq.value = self.lc
            self.lc = None
        else:
            dut.lc_valid.value = 0
        dut.beat_ready.value = 1
        await ReadOnly()
        if self.offer is not None and int(dut.flit_valid.value) and int(dut.flit_ready.value):
            self.offer_index += 1
            if self.offer_index == 8:
                self.offer = None
                self.offer_index = 0
        if int(dut.beat_valid.value):
            if int(dut.beat_first.value):
                self.beats = []
            self.beats.append(int(dut.beat_data.value))
            if int(dut.beat_last.value) and len(self.beats) == 8:
                self.sent.append(join_beats(self.beats))
        self.cycle += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def payloads(self, seq):
        return [flit for flit in self.sent if header_fields(flit)[:2] == (seq, FLIT_PAYLOAD)]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def corrupted_slot_not_delivered(dut):
    bench = Bench(dut)
    await bench.start()
    await bench.run(20)
    bench.offer = packer_flit(random.Random(7))
    await bench.run(60)
    first = bench.payloads(0)
    assert len(first) == 1, "flit 0 was not sent"
    assert crc64_xz(first[0][:CRC_BYTE]) == int.from_bytes(first[0][CRC_BYTE:FEC_BYTE], "little")

    # Bit 40 of beat 1 flips in the RAM, where beat 1 is the upper half of the first word
    await Timer(1, unit="ns")
    ram = dut.u_replay.u_buffer.u_ram
    word = int(ram.memory[0].value)
    ram.memory[0].value = word ^ (1 << (BEAT_BITS + 40))
    bench.lc = (LC_NAK, 0)
    await bench.run(100)
    replays = bench.payloads(0)[1:]
    assert replays, "flit 0 was not replayed"
    flit = replays[0]
    crc_good = crc64_xz(flit[:CRC_BYTE]) == int.from_bytes(flit[CRC_BYTE:FEC_BYTE], "little")
    corrupted = flit[6:CRC_BYTE] != first[0][6:CRC_BYTE]
    assert corrupted, "the upset did not reach the replay"
    assert not crc_good, "the corrupted replay carries a good CRC, so the far end would deliver it"


RTL = [
    "um_pkg.sv",
    "if/um_flit_if.sv",
    "if/um_retry_if.sv",
    "if/um_tx_lc_if.sv",
    "if/um_credit_if.sv",
    "if/um_tx_beat_if.sv",
    "if/um_rx_lc_if.sv",
    "if/um_alarm_if.sv",
    "if/um_link_status_if.sv",
    "sequencer/um_crc64_table_pkg.sv",
    "sequencer/um_crc64_pipe.sv",
    "sequencer/um_flit_select.sv",
    "sequencer/um_lc_merge.sv",
    "sequencer/um_sequencer.sv",
    "lib/um_ram_1p.sv",
    "replay/um_retry_buffer.sv",
    "replay/um_replay_queue.sv",
    "replay/um_replay_controller.sv",
    "replay/um_replay.sv",
]
# The bound checkers are left out, because the sequencer's distributor here takes every beat
TESTBENCH = ["dv/tests/unit/replay/um_tx_retry_tb.sv"]


@pytest.mark.xfail(reason="the retry RAM keeps no check bits, so a replay is sent with a CRC over "
                   "the upset data", strict=False)
def test_retry_integrity():
    run(name="tx_retry_integrity", toplevel="um_tx_retry_tb", rtl=RTL, sources=TESTBENCH,
        testcase="corrupted_slot_not_delivered")
