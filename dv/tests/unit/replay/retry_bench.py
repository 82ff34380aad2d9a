"""Bench parts shared by the directed full-size retry buffer tests."""

import fcntl
import random

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from cocotb_run import build_root, run
from replay_model import stored_beats  # noqa: F401

ACK, NAK, GOBACK = 1, 2, 3
LINK_UP = 4
WIDTH_X4 = 3
SPACE = 1024
DEPTH = 64
BEATS = 8

RTL = [
    "um_pkg.sv",
    "if/um_retry_if.sv",
    "if/um_rx_lc_if.sv",
    "if/um_alarm_if.sv",
    "if/um_link_status_if.sv",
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
TESTBENCH = ["dv/checkers/um_reset_seen.sv", "dv/checkers/um_replay_checker.sv", "dv/tests/unit/replay/um_replay_tb.sv"]


class RetryBench:
    """Sequencer and far receiver around um_replay_tb, with our own record of every flit."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.oldest = 0
        self.next = 0
        self.written = {}
        self.write_beats = None
        self.write_seq = None
        self.write_index = 0
        self.stream = None
        self.stream_cycle = 0
        self.replayed = []

    async def start(self, round_trips):
        """Reset with every input idle and the replay timer and escalation limit at their top
        values, so no time-out go-back or escalation meets the rounds. round_trips gives the
        x4, x2 and x1 round trips."""
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("write_valid", "write_first", "write_last", "replay_start",
                     "replay_beat_ready", "lc_valid", "link_up", "retrain", "session_end"):
            getattr(dut, name).value = 0
        dut.write_data.value = 0
        dut.lc_kind.value = 0
        dut.lc_seq.value = 0
        dut.far_expected_seq.value = 0
        dut.link_state.value = LINK_UP
        dut.tx_width.value = WIDTH_X4
        dut.replay_timeout.value = 0xFFFF
        dut.round_trip_x4.value, dut.round_trip_x2.value, dut.round_trip_x1.value = round_trips
        dut.escalation_limit.value = 15
        await Timer(1, unit="ns")
        Clock(dut.clk, 10, unit="ns").start()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def outstanding(self):
        return (self.next - self.oldest) % SPACE

    def check_replay(self, seq, beats):
        assert seq in self.written, f"replay of {seq}, which was never written"
        for index, (got, expected) in enumerate(zip(beats, self.written[seq])):
            if got != expected:
                owners = [number for number, flit in self.written.items() if got in flit]
                raise AssertionError(f"cycle {self.cycle}: beat {index} of the replay of {seq} "
                                     f"differs from what was written (seen in flits {owners})")
        self.replayed.append(seq)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.tick()

    async def until(self, predicate, limit, what):
        for _ in range(limit):
            if predicate():
                return
            await self.tick()
        raise AssertionError(f"cycle {self.cycle}: timed out waiting for {what}")


def run_full_size(test_module, testcase):
    # shares the full-size build with the other replay tests, so workers take turns on it
    lock_path = build_root() / "replay.lock"
    lock_path.parent.mkdir(parents=True, exist_ok=True)
    with open(lock_path, "w", encoding="utf-8") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        run(name="replay", toplevel="um_replay_tb", rtl=RTL, sources=TESTBENCH,
            test_module=test_module, testcase=testcase)
