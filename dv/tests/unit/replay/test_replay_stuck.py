"""A flit that escalates to retrain again and again with no flit freed fails the link."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from cocotb_run import run

ACK = 1
LINK_UP = 4
LINK_RETRAIN = 5
WIDTH_X4 = 3
SPACE = 1024
BEATS = 8
# Escalations in a row without a freed flit that fail the link, as the specification gives it
RETRAIN_LIMIT = 4
WATCHDOG_US = 2000


class Bench:
    """Sequencer and link manager around um_replay_tb. Every offered replay is started at once and
    streamed at full rate, and every escalation is answered with a retrain and a link-up at which
    the far end still expects A."""

    def __init__(self, dut):
        self.dut = dut
        self.streaming = 0
        self.escalations = 0
        self.stuck_at = None

    async def start(self):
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
        # the replay timer goes back to A every 100 cycles, and two go-backs escalate
        dut.replay_timeout.value = 100
        dut.round_trip_x4.value = 160
        dut.round_trip_x2.value = 208
        dut.round_trip_x1.value = 304
        dut.escalation_limit.value = 2
        await Timer(1, unit="ns")
        Clock(dut.clk, 10, unit="ns").start()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def tick(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        assert not int(dut.fatal_other.value) and not int(dut.fatal_transmit_state.value)
        if int(dut.event_escalation.value):
            self.escalations += 1
        if int(dut.fatal_replay_stuck.value) and self.stuck_at is None:
            self.stuck_at = self.escalations
        dut.replay_start.value = 0
        if self.streaming:
            self.streaming -= 1
        elif int(dut.replay_pending.value):
            dut.replay_start.value = 1
            self.streaming = BEATS
        dut.replay_beat_ready.value = 1

    async def write_flits(self, count):
        dut = self.dut
        for _ in range(count):
            for beat in range(BEATS):
                dut.write_valid.value = 1
                dut.write_first.value = int(beat == 0)
                dut.write_last.value = int(beat == BEATS - 1)
                dut.write_data.value = beat
                await self.tick()
            dut.write_valid.value = 0
            dut.write_first.value = 0
            dut.write_last.value = 0
        for _ in range(4):
            await self.tick()

    def oldest(self):
        controller = self.dut.u_dut.u_controller
        return int(controller.oldest.value)

    async def retrain_round(self):
        """Wait for the next escalation, then retrain and come up with the far end at A."""
        dut = self.dut
        count = self.escalations
        for _ in range(2000):
            await self.tick()
            if self.escalations > count:
                break
        assert self.escalations == count + 1, "no escalation"
        dut.link_state.value = LINK_RETRAIN
        dut.retrain.value = 1
        await self.tick()
        dut.retrain.value = 0
        for _ in range(20):
            await self.tick()
        dut.link_state.value = LINK_UP
        dut.link_up.value = 1
        dut.far_expected_seq.value = self.oldest()
        await self.tick()
        dut.link_up.value = 0

    async def ack(self, seq):
        dut = self.dut
        dut.lc_valid.value = 1
        dut.lc_kind.value = ACK
        dut.lc_seq.value = seq % SPACE
        await self.tick()
        dut.lc_valid.value = 0
        dut.lc_kind.value = 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def retrains_without_progress(dut):
    bench = Bench(dut)
    await bench.start()
    await bench.write_flits(3)

    # Escalations in a row with A standing still: the limit's escalation fails the link
    for round_number in range(1, RETRAIN_LIMIT + 1):
        await bench.retrain_round()
        stuck = int(dut.fatal_replay_stuck.value)
        assert stuck == (round_number == RETRAIN_LIMIT), (
            f"REPLAY_STUCK {stuck} after escalation {round_number}")
    assert bench.stuck_at == RETRAIN_LIMIT

    # It holds until the session ends, which clears it
    for _ in range(50):
        await bench.tick()
    assert int(dut.fatal_replay_stuck.value)
    dut.session_end.value = 1
    await bench.tick()
    dut.session_end.value = 0
    await bench.tick()
    await bench.tick()
    assert not int(dut.fatal_replay_stuck.value), "session end left REPLAY_STUCK set"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def freed_flit_restarts_the_count(dut):
    bench = Bench(dut)
    await bench.start()
    await bench.write_flits(4)

    # Two escalations, a freed flit, then the limit's worth again before the link fails
    for _ in range(2):
        await bench.retrain_round()
    await bench.ack(bench.oldest())
    for round_number in range(1, RETRAIN_LIMIT + 1):
        await bench.retrain_round()
        stuck = int(dut.fatal_replay_stuck.value)
        assert stuck == (round_number == RETRAIN_LIMIT), (
            f"REPLAY_STUCK {stuck} after escalation {round_number} behind the freed flit")

    # The far end's expected number at link-up frees flits too
    dut.session_end.value = 1
    await bench.tick()
    dut.session_end.value = 0
    await bench.tick()
    await bench.write_flits(RETRAIN_LIMIT + 2)
    for _ in range(RETRAIN_LIMIT + 1):
        count = bench.escalations
        for _ in range(2000):
            await bench.tick()
            if bench.escalations > count:
                break
        dut.link_state.value = LINK_RETRAIN
        dut.retrain.value = 1
        await bench.tick()
        dut.retrain.value = 0
        for _ in range(20):
            await bench.tick()
        dut.link_state.value = LINK_UP
        dut.link_up.value = 1
        dut.far_expected_seq.value = (bench.oldest() + 1) % SPACE
        await bench.tick()
        dut.link_up.value = 0
    assert not int(dut.fatal_replay_stuck.value), "REPLAY_STUCK although every link-up freed a flit"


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
TESTBENCH = [
    "dv/checkers/um_reset_seen.sv",
    "dv/checkers/um_replay_checker.sv",
    "dv/tests/unit/replay/um_replay_tb.sv",
]


def test_replay_stuck():
    from cocotb_tools.runner import get_results

    results = run(name="replay_stuck", toplevel="um_replay_tb", rtl=RTL, sources=TESTBENCH,
                  testcase=["retrains_without_progress", "freed_flit_restarts_the_count"])
    _, failures = get_results(results)
    assert failures == 0, f"{failures} replay stuck cases failed"
