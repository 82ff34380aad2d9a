"""Upsets of A and N: one copy is voted out, two copies leave N - A above the retry depth."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from cocotb_run import run

ACK = 1
LINK_UP = 4
WIDTH_X4 = 3
SPACE = 1024
DEPTH = 64
BEATS = 8
WATCHDOG_US = 500


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.protocol_errors = 0
        self.full_low = 0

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
        # no time-out go-back and no escalation during the test
        dut.replay_timeout.value = 0xFFFF
        dut.round_trip_x4.value = 160
        dut.round_trip_x2.value = 208
        dut.round_trip_x1.value = 304
        dut.escalation_limit.value = 15
        await Timer(1, unit="ns")
        Clock(dut.clk, 10, unit="ns").start()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def tick(self):
        await FallingEdge(self.dut.clk)
        self.protocol_errors += int(self.dut.event_protocol_error.value)

    async def write_flits(self, count):
        dut = self.dut
        for _ in range(count):
            assert not int(dut.full.value), "retry buffer full before the upset"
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

    async def ack(self, seq):
        dut = self.dut
        dut.lc_valid.value = 1
        dut.lc_kind.value = ACK
        dut.lc_seq.value = seq % SPACE
        await self.tick()
        dut.lc_valid.value = 0
        dut.lc_kind.value = 0

    def window(self):
        # N - A in full, since the outstanding port is only seven bits wide
        return int(self.dut.u_dut.window_count.value)

    def controller(self):
        return self.dut.u_dut.u_controller

    def fatal(self):
        dut = self.dut
        assert not int(dut.fatal_other.value), "fatal cause outside the replay controller's bits"
        assert not int(dut.fatal_replay_stuck.value), "replay stuck raised by a window upset"
        return int(dut.fatal_transmit_state.value)


def upset(vote, value, copies):
    """Force copies of a triplicated register for one cycle, as an upset of each would."""
    for copy in copies:
        getattr(vote, f"copy{copy}_q").value = value


async def hold_broken(bench, cycles):
    """Full must stay high while N - A is above the depth."""
    for _ in range(cycles):
        await bench.tick()
        assert int(bench.dut.full.value), f"full low with N - A = {bench.window()}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def next_upset(dut):
    bench = Bench(dut)
    await bench.start()
    await bench.write_flits(3)
    assert bench.window() == 3

    # N moves 100 on in two of its three copies, as if three of their bits flipped
    value = (int(bench.controller().next.value) + 100) % SPACE
    upset(bench.controller().u_next, value, (0, 2))
    await bench.tick()
    assert bench.window() == 103
    await hold_broken(bench, 200)
    assert bench.protocol_errors == 1, f"{bench.protocol_errors} protocol errors reported"
    assert bench.fatal(), "broken window without TRANSMIT_STATE"

    # Only a session end repairs N, and the window is usable again after it
    dut.session_end.value = 1
    await bench.tick()
    dut.session_end.value = 0
    for _ in range(3):
        await bench.tick()
    assert bench.window() == 0 and not int(dut.full.value), "session end did not clear the window"
    assert not bench.fatal(), "session end did not clear TRANSMIT_STATE"
    await bench.write_flits(2)
    assert bench.window() == 2
    assert bench.protocol_errors == 1


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def oldest_upset(dut):
    bench = Bench(dut)
    await bench.start()
    await bench.write_flits(4)
    next_seq = int(bench.controller().next.value)

    # A falls 128 behind in two copies, so N - A reads 132
    value = (int(bench.controller().oldest.value) - 128) % SPACE
    upset(bench.controller().u_oldest, value, (0, 1))
    await bench.tick()
    assert bench.window() == 132
    await hold_broken(bench, 100)
    assert bench.protocol_errors == 1, f"{bench.protocol_errors} protocol errors reported"
    assert bench.fatal(), "broken window without TRANSMIT_STATE"

    # The far end's next ACK of everything it has received repairs A
    await bench.ack(next_seq - 1)
    for _ in range(3):
        await bench.tick()
    assert bench.window() == 0 and not int(dut.full.value), f"window {bench.window()} after the ACK"
    await bench.write_flits(2)
    assert bench.window() == 2
    assert bench.protocol_errors == 1
    assert bench.fatal(), "TRANSMIT_STATE must hold until the session ends"


async def single_upset(dut, name, offset):
    bench = Bench(dut)
    await bench.start()
    await bench.write_flits(3)
    vote = getattr(bench.controller(), f"u_{name}")
    before = int(vote.q.value)

    # Each copy in turn takes a wrong value for one cycle, and the vote never shows it
    for copy in range(3):
        upset(vote, (before + offset) % SPACE, (copy,))
        await bench.tick()
        assert int(vote.q.value) == before, f"{name} copy {copy} upset reached the vote"
        await bench.tick()
        copies = [int(getattr(vote, f"copy{index}_q").value) for index in range(3)]
        assert copies == [before] * 3, f"{name} copy {copy} not scrubbed: {copies}"
    assert bench.window() == 3 and not int(dut.full.value)
    assert bench.protocol_errors == 0 and not bench.fatal()

    # The window carries on as before
    await bench.write_flits(2)
    assert bench.window() == 5
    await bench.ack(int(bench.controller().next.value) - 1)
    for _ in range(3):
        await bench.tick()
    assert bench.window() == 0
    assert bench.protocol_errors == 0 and not bench.fatal()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def next_single_upset(dut):
    await single_upset(dut, "next", 100)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def oldest_single_upset(dut):
    await single_upset(dut, "oldest", SPACE - 128)


async def discard_after_break(dut, name, offset, written, acked):
    """The session end after a broken window counts the flits written and not yet freed."""
    bench = Bench(dut)
    await bench.start()
    await bench.write_flits(written)
    first = int(bench.controller().oldest.value)
    vote = getattr(bench.controller(), f"u_{name}")
    upset(vote, (int(vote.q.value) + offset) % SPACE, (0, 2))
    await bench.tick()
    assert bench.window() > DEPTH, f"window {bench.window()} after the upset"
    await hold_broken(bench, 20)
    if acked:
        await bench.ack(first + acked - 1)
    for _ in range(4):
        await bench.tick()

    dut.session_end.value = 1
    await bench.tick()
    dut.session_end.value = 0
    discarded = int(dut.event_discarded.value)
    assert discarded == written - acked, f"{discarded} flits discarded, {written - acked} were held"
    await bench.tick()
    assert int(dut.event_discarded.value) == 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def discard_after_next_upset_empty(dut):
    await discard_after_break(dut, "next", 100, written=0, acked=0)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def discard_after_next_upset_acked(dut):
    await discard_after_break(dut, "next", 100, written=5, acked=2)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def discard_after_oldest_upset(dut):
    await discard_after_break(dut, "oldest", SPACE - 128, written=4, acked=0)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def discard_after_oldest_upset_acked(dut):
    # The ACK sets A from the far end's number, so the window is whole again before the end
    await discard_after_break(dut, "oldest", SPACE - 128, written=4, acked=1)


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
# The bound checker is left out, because its window assertion fires on the upset by design
TESTBENCH = ["dv/tests/unit/replay/um_replay_tb.sv"]


def test_window_upset():
    from cocotb_tools.runner import get_results

    results = run(name="replay_window_upset", toplevel="um_replay_tb", rtl=RTL, sources=TESTBENCH,
                  testcase=["next_upset", "oldest_upset", "next_single_upset",
                            "oldest_single_upset", "discard_after_next_upset_empty",
                            "discard_after_next_upset_acked", "discard_after_oldest_upset",
                            "discard_after_oldest_upset_acked"])
    _, failures = get_results(results)
    assert failures == 0, f"{failures} window upset cases failed"
