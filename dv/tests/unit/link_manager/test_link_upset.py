"""Single upsets of the link manager's persistent state while the link is up."""

import cocotb
import pytest
from cocotb.triggers import Timer

from cocotb_run import run
from test_link_manager import (
    BLOCK_PERIOD,
    STATUS,
    UP,
    WATCHDOG_MS,
    Block,
    bring_up,
    start,
    unit_files,
)

# Vote register of each case, below u_link_manager
VOTES = {
    "state": "u_state_vote",
    "allowed_lanes": "u_allowed_vote",
    "frozen_mask": "u_frozen_vote",
    "lane_set": "u_lane_set_vote",
    "session_flags": "u_session.u_flags_vote",
    "degrade_marks": "u_degrade_monitor.u_marks_vote",
}
SETTLE_CYCLES = 2 * BLOCK_PERIOD
STATUS_FIELDS = ("state", "tx_lanes", "rx_lanes", "lane_degraded", "session", "session_confirmed")


def handle_of(dut, path):
    handle = dut.u_link_manager
    for part in path.split("."):
        handle = getattr(handle, part)
    return handle


def snapshot(env):
    dut = env.dut
    status = env.status()
    local = Block.unpack(int(dut.local_param.value))
    picture = {name: STATUS.get(status, name) for name in STATUS_FIELDS}
    picture.update(
        tx_mode=int(dut.tx_mode.value),
        tx_lane_enable=int(dut.tx_lane_enable.value),
        rx_enable=int(dut.rx_enable.value),
        accept_messages=int(dut.accept_messages.value),
        advertised=(local.state, local.ready, local.lane_good, local.session),
    )
    return picture


async def expect_undisturbed(env, before, mark, label):
    await env.run(SETTLE_CYCLES)
    assert env.dut_state == UP and env.far.state == UP, f"{label}: link left up"
    assert not env.states_since(mark), f"{label}: transitions {env.states_since(mark)}"
    assert not [when for when, _ in env.events if when >= mark], f"{label}: events after the upset"
    assert not [when for when, _ in env.session_ends if when >= mark], f"{label}: session ended"
    assert snapshot(env) == before, f"{label}: {snapshot(env)} against {before}"


@cocotb.test(timeout_time=WATCHDOG_MS * 2, timeout_unit="ms")
async def vote_upsets_while_up(dut):
    """Every bit of one copy of each vote register inverted in turn, the link stays up unchanged."""
    env = await start(dut)
    await bring_up(env)
    await env.run(BLOCK_PERIOD)
    before = snapshot(env)
    assert before["session_confirmed"] == 1 and before["tx_mode"] != 0

    for copy, (label, path) in enumerate(VOTES.items()):
        vote = handle_of(dut, path)
        values = [int(getattr(vote, f"copy{index}_q").value) for index in range(3)]
        assert values[0] == values[1] == values[2], f"{label}: copies differ before the upset"
        width = len(getattr(vote, "copy0_q"))
        target = getattr(vote, f"copy{copy % 3}_q")
        mark = env.now + 1
        await Timer(1, unit="ns")
        target.value = values[0] ^ ((1 << width) - 1)
        await expect_undisturbed(env, before, mark, label)
        after = [int(getattr(vote, f"copy{index}_q").value) for index in range(3)]
        assert after == values, f"{label}: copies {after} not scrubbed back to {values[0]}"


@cocotb.test(timeout_time=WATCHDOG_MS * 2, timeout_unit="ms")
async def degrade_count_upset(dut):
    """A high bit flipped in a lane's error count marks nothing, and the count restarts."""
    env = await start(dut)
    await bring_up(env)
    await env.run(BLOCK_PERIOD)
    before = snapshot(env)
    monitor = dut.u_link_manager.u_degrade_monitor
    count_width = len(monitor.count) // 4
    mark = env.now + 1
    await Timer(1, unit="ns")
    # Bit 12 of lane 2 is 4,096, over the threshold of 2,048
    monitor.count.value = int(monitor.count.value) ^ (1 << (2 * count_width + 12))
    await expect_undisturbed(env, before, mark, "degrade count")
    assert int(monitor.count.value) >> (2 * count_width) & ((1 << count_width) - 1) < 2048


# Upset builds leave the bound checker out
SOURCES = ["dv/tests/unit/link_manager/um_link_manager_tb.sv"]
RTL = [
    "um_pkg.sv",
    "if/um_lane_status_if.sv",
    "if/um_rx_status_if.sv",
    "if/um_alarm_if.sv",
    "if/um_link_status_if.sv",
] + unit_files("link_manager")


def test_link_upset():
    run(
        name="link_upset",
        toplevel="um_link_manager_tb",
        rtl=RTL,
        sources=SOURCES,
        testcase=["vote_upsets_while_up", "degrade_count_upset"],
    )


if __name__ == "__main__":
    pytest.main([__file__])
