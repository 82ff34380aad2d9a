"""Replays through the sequencer and retry buffer carry new link control under a CRC that still
matches the flit, checked against the reference model's CRC-64."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from cocotb_run import REPO_ROOT, run
from model.crc import crc64_xz

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "sequencer"))
from sequencer_model import CRC_BYTE, FEC_BYTE, FLIT_PAYLOAD, header_fields, join_beats, packer_flit, split_beats  # noqa: E402, I001

LC_ACK = 1
LC_NAK = 2
LC_GOBACK = 3
SPACE = 1024
FLITS = 300
WATCHDOG_US = 5000


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.beats = []
        self.offer = None
        self.offer_index = 0
        self.offered = 0
        self.first = {}
        self.replays = 0
        self.lc_changed = 0

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("flit_valid", "flit_data", "flit_last", "lc_valid", "lc_kind", "lc_seq",
                     "tx_seq", "grant_counter", "beat_ready"):
            getattr(dut, name).value = 0
        dut.tx_kind.value = LC_ACK
        await Timer(1, unit="ns")
        Clock(dut.clk, 10, unit="ns").start()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def window(self):
        # A and N only steer the stimulus, the checks never use them
        controller = self.dut.u_replay.u_controller
        return int(controller.oldest.value), int(controller.next.value)

    def link_control(self):
        oldest, next_seq = self.window()
        outstanding = (next_seq - oldest) % SPACE
        if not outstanding or self.rng.random() > 0.08:
            return None
        pick = (oldest + self.rng.randrange(outstanding)) % SPACE
        roll = self.rng.random()
        if roll < 0.5:
            return (LC_NAK, pick)
        if roll < 0.6:
            return (LC_GOBACK, pick)
        return (LC_ACK, pick)

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        if self.offer is None and self.offered < FLITS and self.rng.random() < 0.5:
            self.offer = split_beats(packer_flit(self.rng))
            self.offer_index = 0
        if self.offer is not None:
            dut.flit_valid.value = 1
            dut.flit_data.value = self.offer[self.offer_index]
            dut.flit_last.value = int(self.offer_index == 7)
        else:
            dut.flit_valid.value = 0
            dut.flit_last.value = 0
        lc = self.link_control()
        dut.lc_valid.value = int(lc is not None)
        if lc is not None:
            dut.lc_kind.value, dut.lc_seq.value = lc
        dut.tx_kind.value = self.rng.randrange(1, 4)
        dut.tx_seq.value = self.rng.randrange(SPACE)
        dut.grant_counter.value = self.rng.getrandbits(20)
        dut.beat_ready.value = 1
        await ReadOnly()
        if self.offer is not None and int(dut.flit_ready.value):
            self.offer_index += 1
            if self.offer_index == 8:
                self.offer = None
                self.offered += 1
        if int(dut.beat_valid.value):
            if int(dut.beat_first.value):
                self.beats = []
            self.beats.append(int(dut.beat_data.value))
            if int(dut.beat_last.value):
                assert len(self.beats) == 8, f"cycle {self.cycle}: flit of {len(self.beats)} beats"
                self.check(join_beats(self.beats))
        self.cycle += 1

    def check(self, flit):
        stored = int.from_bytes(flit[CRC_BYTE:FEC_BYTE], "little")
        assert stored == crc64_xz(flit[:CRC_BYTE]), f"cycle {self.cycle}: flit sent with a bad CRC"
        seq, flit_type, _ = header_fields(flit)
        if flit_type != FLIT_PAYLOAD:
            return
        if seq not in self.first:
            self.first[seq] = flit
            return
        first = self.first[seq]
        assert flit[:2] == first[:2] and flit[6:CRC_BYTE] == first[6:CRC_BYTE], (
            f"cycle {self.cycle}: replay of {seq} differs from its first transmission")
        self.replays += 1
        self.lc_changed += flit[2:6] != first[2:6]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def replays_under_new_link_control(dut):
    bench = Bench(dut, 4242)
    await bench.start()
    while bench.offered < FLITS:
        await bench.step()
    for _ in range(400):
        await bench.step()
    dut._log.info(f"{len(bench.first)} flits, {bench.replays} replays, {bench.lc_changed} with new "
                  f"link control")
    assert len(bench.first) == FLITS
    assert bench.replays > 100 and bench.lc_changed > 0.9 * bench.replays
    assert not int(dut.fatal.value) and not int(dut.protocol_error.value)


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
# The replay checker is bound, the sequencer's is not, because the distributor here takes every
# beat at once rather than in lane slots
TESTBENCH = [
    "dv/checkers/um_reset_seen.sv",
    "dv/checkers/um_replay_checker.sv",
    "dv/tests/unit/replay/um_tx_retry_tb.sv",
]


def test_replay_crc():
    from cocotb_tools.runner import get_results

    assert (REPO_ROOT / "dv" / "model" / "crc.py").is_file()
    results = run(name="tx_retry_crc", toplevel="um_tx_retry_tb", rtl=RTL, sources=TESTBENCH,
                  testcase="replays_under_new_link_control")
    _, failures = get_results(results)
    assert failures == 0, "replay CRC case failed"
