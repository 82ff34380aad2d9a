"""An upset in the retry RAM is corrected on the replay read, or else it must not reach the far end
as a flit with a good CRC."""

import random
import sys
from pathlib import Path

import cocotb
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
WORD_BITS = 2 * BEAT_BITS
CRC_BIT = 144
WATCHDOG_US = 1000
# A NAK of a flit replayed less than a round trip ago is ignored
NAK_SPACING = 200


def crc_good(flit):
    return crc64_xz(flit[:CRC_BYTE]) == int.from_bytes(flit[CRC_BYTE:FEC_BYTE], "little")


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(11)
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
        dut.tx_kind.value = 1
        dut.tx_seq.value = 0
        dut.grant_counter.value = 0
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
        # outgoing link control changes under the flits, so a replay never repeats it
        dut.tx_kind.value = self.rng.randrange(1, 4)
        dut.tx_seq.value = self.rng.randrange(1024)
        dut.grant_counter.value = self.rng.getrandbits(20)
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

    async def replay(self, seq):
        """NAK seq and return its replayed flit."""
        before = len(self.payloads(seq))
        self.lc = (LC_NAK, seq)
        await self.run(NAK_SPACING)
        flits = self.payloads(seq)
        assert len(flits) == before + 1, f"flit {seq} was not replayed"
        return flits[-1]

    async def flip(self, address, *bits):
        await Timer(1, unit="ns")
        ram = self.dut.u_replay.u_buffer.u_ram.u_data
        value = int(ram.memory[address].value)
        for bit in bits:
            value ^= 1 << bit
        ram.memory[address].value = value


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def corrupted_slot_not_delivered(dut):
    bench = Bench(dut)
    await bench.start()
    await bench.run(20)
    bench.offer = packer_flit(random.Random(7))
    await bench.run(60)
    first = bench.payloads(0)
    assert len(first) == 1, "flit 0 was not sent"
    assert crc_good(first[0])

    # An untouched slot replays under a good CRC, with new link control
    replay = await bench.replay(0)
    assert replay[2:6] != first[0][2:6], "the replay repeated the link control"
    assert replay[6:CRC_BYTE] == first[0][6:CRC_BYTE] and crc_good(replay)

    # Bit 40 of beat 1, the upper half of the first word, flips in the RAM. The check bits
    # correct it on the read.
    await bench.flip(0, BEAT_BITS + 40)
    replay = await bench.replay(0)
    assert replay[6:CRC_BYTE] == first[0][6:CRC_BYTE] and crc_good(replay), \
        "a single upset was not corrected"

    # Bit 41 of the same group flips too. The pair is replayed as read and fails the CRC.
    await bench.flip(0, BEAT_BITS + 41)
    replay = await bench.replay(0)
    assert replay[6:CRC_BYTE] != first[0][6:CRC_BYTE], "the upsets did not reach the replay"
    assert not crc_good(replay), "the corrupted replay carries a good CRC, so the far end would deliver it"

    # Both bits flip back, and the stored CRC is upset instead (beat 7, word 3), once and then
    # twice in one group
    await bench.flip(0, BEAT_BITS + 40, BEAT_BITS + 41)
    await bench.flip(3, BEAT_BITS + CRC_BIT + 9)
    replay = await bench.replay(0)
    assert replay[6:CRC_BYTE] == first[0][6:CRC_BYTE] and crc_good(replay), \
        "a single upset of the stored CRC was not corrected"
    await bench.flip(3, BEAT_BITS + CRC_BIT + 10)
    replay = await bench.replay(0)
    assert replay[6:CRC_BYTE] == first[0][6:CRC_BYTE]
    assert not crc_good(replay), "an upset of the stored CRC was replayed under a good CRC"

    # A header bit of the slot (the sequence number) is not rebuilt on a replay either. One bit
    # is corrected, and two bits send the flit under another number with a bad CRC.
    await bench.flip(3, BEAT_BITS + CRC_BIT + 9, BEAT_BITS + CRC_BIT + 10)
    replay = await bench.replay(0)
    assert crc_good(replay)
    await bench.flip(0, 3)
    replay = await bench.replay(0)
    assert crc_good(replay) and replay[6:CRC_BYTE] == first[0][6:CRC_BYTE], \
        "a single upset of the sequence number was not corrected"
    await bench.flip(0, 2)
    bench.lc = (LC_NAK, 0)
    await bench.run(NAK_SPACING)
    flits = bench.payloads(12)
    assert len(flits) == 1, "the replay with the upset sequence number was not sent"
    assert not crc_good(flits[0]), "a replay with an upset sequence number carries a good CRC"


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
    "lib/um_secded_pkg.sv",
    "lib/um_secded_encode.sv",
    "lib/um_secded_decode.sv",
    "lib/um_ram_1p.sv",
    "lib/um_ram_1p_ecc.sv",
    "lib/um_vote_reg.sv",
    "replay/um_retry_buffer.sv",
    "replay/um_replay_queue.sv",
    "replay/um_replay_controller.sv",
    "replay/um_replay.sv",
]
# The bound checkers are left out, because the sequencer's distributor here takes every beat
TESTBENCH = ["dv/tests/unit/replay/um_tx_retry_tb.sv"]


def test_retry_integrity():
    run(name="tx_retry_integrity", toplevel="um_tx_retry_tb", rtl=RTL, sources=TESTBENCH,
        testcase="corrupted_slot_not_delivered")
