"""Single upsets of the link manager's registers, while up and around a retrain or a restart."""

import cocotb
import pytest
from cocotb.triggers import ReadOnly, Timer

from cocotb_run import run
from test_link_manager import (
    BLOCK_PERIOD,
    EXCHANGE,
    LOCK,
    STATUS,
    UP,
    WATCHDOG_MS,
    Block,
    FarEnd,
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
# Registers voted for their effect in other units, with the bits inverted in one copy. The far
# state is flipped from up to lock with its valid bit kept.
COMMANDS = {
    "link_up": ("u_link_up_vote", None),
    "retrain": ("u_retrain_vote", None),
    "mode": ("u_mode_vote", None),
    "degrade_event": ("u_degrade_monitor.u_event_vote", None),
    "far_state": ("u_param_filter.u_far_state_vote", 0b0101),
    "lane_good": ("u_input_vote", 0b111100),
    "escalate": ("u_input_vote", 0b000010),
    "fatal": ("u_input_vote", 0b000001),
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
        far_expected_seq=int(dut.far_expected_seq.value),
        pulses=(int(dut.link_up.value), int(dut.retrain.value), int(dut.session_end.value)),
        events=int(dut.events.value),
    )
    return picture


async def expect_undisturbed(env, before, mark, label):
    # The outputs are compared in the cycle of the upset and in every cycle after it, because a
    # plain flop would be reloaded at the next edge and show only until then
    await ReadOnly()
    changes = []
    for cycle in range(SETTLE_CYCLES + 1):
        if cycle:
            await env.run(1)
        now = snapshot(env)
        if now != before:
            moved = {key: value for key, value in now.items() if before[key] != value}
            changes.append((env.now, moved))
    assert not changes, f"{label}: outputs changed {changes[:4]} from {before}"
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


async def command_upset(dut, label):
    """One copy of a command, mode, far state or input vote register upset while up."""
    path, mask = COMMANDS[label]
    env = await start(dut)
    await bring_up(env)
    # The far state is forgotten at link-up and comes back with the second block after it
    await env.run(3 * BLOCK_PERIOD)
    before = snapshot(env)
    vote = handle_of(dut, path)
    width = len(vote.copy0_q)
    values = [int(getattr(vote, f"copy{index}_q").value) for index in range(3)]
    assert values[0] == values[1] == values[2], f"{label}: copies differ before the upset"
    if label == "far_state":
        assert values[0] == 1 << 3 | UP, f"far state {values[0]} is not a valid up"
    mark = env.now + 1
    await Timer(1, unit="ns")
    vote.copy1_q.value = values[0] ^ (mask if mask is not None else (1 << width) - 1)
    await expect_undisturbed(env, before, mark, label)
    after = [int(getattr(vote, f"copy{index}_q").value) for index in range(3)]
    assert after == values, f"{label}: copies {after} not scrubbed back to {values[0]}"


@cocotb.test(timeout_time=WATCHDOG_MS * 2, timeout_unit="ms")
async def link_up_copy(dut):
    """link_up and its sequence number."""
    await command_upset(dut, "link_up")


@cocotb.test(timeout_time=WATCHDOG_MS * 2, timeout_unit="ms")
async def retrain_copy(dut):
    """The retrain pulse and the retrain event."""
    await command_upset(dut, "retrain")


@cocotb.test(timeout_time=WATCHDOG_MS * 2, timeout_unit="ms")
async def mode_copy(dut):
    """tx_mode and rx_enable."""
    await command_upset(dut, "mode")


@cocotb.test(timeout_time=WATCHDOG_MS * 2, timeout_unit="ms")
async def degrade_event_copy(dut):
    """The degrade event, which would retrain the link."""
    await command_upset(dut, "degrade_event")


@cocotb.test(timeout_time=WATCHDOG_MS * 2, timeout_unit="ms")
async def far_state_copy(dut):
    """The far state turned from up to lock."""
    await command_upset(dut, "far_state")


@cocotb.test(timeout_time=WATCHDOG_MS * 2, timeout_unit="ms")
async def lane_good_copy(dut):
    """Every lane of the input copy of lane_good dropped."""
    await command_upset(dut, "lane_good")


@cocotb.test(timeout_time=WATCHDOG_MS * 2, timeout_unit="ms")
async def escalate_copy(dut):
    """The input copy of the replay escalation raised."""
    await command_upset(dut, "escalate")


@cocotb.test(timeout_time=WATCHDOG_MS * 2, timeout_unit="ms")
async def fatal_copy(dut):
    """The input copy of the fatal flag raised, which would fail the link."""
    await command_upset(dut, "fatal")


FAR_EXPECTED = 0x155
FAR_VALID_BIT = 1 << 11
SEQ_MASK = (1 << 10) - 1


async def retrain_to(env, state):
    env.pulse("retrain_request")
    await env.wait_state(state, 8 * BLOCK_PERIOD)


async def expect_same_session(env, mark, label):
    await bring_up(env)
    await env.run(BLOCK_PERIOD)
    assert [seq for when, seq in env.link_ups if when >= mark] == [FAR_EXPECTED], (
        f"{label}: link-up numbers {env.link_ups}"
    )
    assert not [when for when, _ in env.session_ends if when >= mark], f"{label}: session ended"
    assert STATUS.get(env.status(), "session") == 1, f"{label}: session lost"


@cocotb.test(timeout_time=WATCHDOG_MS * 2, timeout_unit="ms")
async def far_valid_copy(dut):
    """The far exchange flag raised in one copy in exchange after a retrain, before the far end's
    blocks agree. Without the vote the flag would stand for a far end without a session, which
    ends ours."""
    env = await start(dut, far=FarEnd(expected_seq=FAR_EXPECTED))
    await bring_up(env)
    await env.run(BLOCK_PERIOD)
    await retrain_to(env, EXCHANGE)
    vote = handle_of(dut, "u_param_filter.u_far_vote")
    values = [int(getattr(vote, f"copy{index}_q").value) for index in range(3)]
    assert values == [0, 0, 0], f"far exchange already taken: {values}"
    mark = env.now + 1
    await Timer(1, unit="ns")
    vote.copy1_q.value = FAR_VALID_BIT
    await ReadOnly()
    assert int(dut.session_end.value) == 0, "session end in the cycle of the upset"
    await expect_same_session(env, mark, "far valid")


@cocotb.test(timeout_time=WATCHDOG_MS * 2, timeout_unit="ms")
async def far_number_copy(dut):
    """The far end's expected number inverted in one copy in the cycle before link-up after a
    retrain. Without the vote the go-back would start from the wrong number."""
    env = await start(dut, far=FarEnd(expected_seq=FAR_EXPECTED))
    await bring_up(env)
    await env.run(BLOCK_PERIOD)
    await retrain_to(env, EXCHANGE)
    going_up = dut.u_link_manager.going_up
    reached = await env.run(16 * BLOCK_PERIOD, until=lambda: int(going_up.value) == 1)
    assert reached, "no link-up after the retrain"
    vote = handle_of(dut, "u_param_filter.u_far_vote")
    values = [int(getattr(vote, f"copy{index}_q").value) for index in range(3)]
    assert values == [values[0]] * 3 and values[0] & SEQ_MASK == FAR_EXPECTED, values
    mark = env.now
    await Timer(1, unit="ns")
    vote.copy1_q.value = values[0] ^ SEQ_MASK
    await expect_same_session(env, mark, "far number")


DRAIN_CYCLES = 31
HOLD_EMPTY_BIT = 0b01
GOOD_TRAFFIC_BIT = 0b10


async def restart_to_lock(env):
    env.pulse("link_restart")
    await env.wait_state(LOCK, 4)


@cocotb.test(timeout_time=WATCHDOG_MS * 2, timeout_unit="ms")
async def hold_empty_copy(dut):
    """The copy of the hold buffer's empty flag raised in one copy while a restart waits for the
    hold buffer. Without the vote the session would end with flits still held."""
    env = await start(dut)
    await bring_up(env)
    await env.run(BLOCK_PERIOD)
    env.hold_empty = 0
    await restart_to_lock(env)
    await env.run(2 * DRAIN_CYCLES)
    assert not env.session_ends, "session ended with the hold buffer in use"
    vote = handle_of(dut, "u_session_input_vote")
    values = [int(getattr(vote, f"copy{index}_q").value) for index in range(3)]
    assert values == [values[0]] * 3 and not values[0] & HOLD_EMPTY_BIT, values
    mark = env.now + 1
    await Timer(1, unit="ns")
    vote.copy1_q.value = values[0] | HOLD_EMPTY_BIT
    await ReadOnly()
    assert int(dut.session_end.value) == 0, "session end in the cycle of the upset"
    await env.run(2 * DRAIN_CYCLES)
    assert not [when for when, _ in env.session_ends if when >= mark], "session ended early"
    env.hold_empty = 1
    emptied = env.now
    await env.run(8)
    assert [when for when, _ in env.session_ends] and env.session_ends[0][0] > emptied
    assert len(env.session_ends) == 1


@cocotb.test(timeout_time=WATCHDOG_MS * 2, timeout_unit="ms")
async def drain_count_copy(dut):
    """The drain count set to its end in one copy a few cycles after a restart turned reception
    off. Without the vote the session would end while flits can still be in the receive path."""
    env = await start(dut)
    await bring_up(env)
    await env.run(BLOCK_PERIOD)
    await restart_to_lock(env)
    off = env.now
    assert int(dut.rx_enable.value) == 0
    await env.run(4)
    vote = handle_of(dut, "u_session.u_drain_vote")
    values = [int(getattr(vote, f"copy{index}_q").value) for index in range(3)]
    assert values == [values[0]] * 3 and values[0] < DRAIN_CYCLES, values
    await Timer(1, unit="ns")
    vote.copy1_q.value = DRAIN_CYCLES
    await ReadOnly()
    assert int(dut.session_end.value) == 0, "session end in the cycle of the upset"
    await env.run(2 * DRAIN_CYCLES)
    ends = [when for when, _ in env.session_ends]
    assert len(ends) == 1 and ends[0] >= off + DRAIN_CYCLES, f"session end {ends}, rx off at {off}"


@cocotb.test(timeout_time=WATCHDOG_MS * 2, timeout_unit="ms")
async def good_traffic_copy(dut):
    """The copy of the good-traffic flag raised in one copy after link-up while the far end's
    traffic is held back. Without the vote the new session would be confirmed early."""
    env = await start(dut)
    env.suppress_traffic_to_dut = True
    await env.wait_state(UP, 20 * BLOCK_PERIOD)
    await env.run(BLOCK_PERIOD)
    assert STATUS.get(env.status(), "session_confirmed") == 0
    vote = handle_of(dut, "u_session_input_vote")
    values = [int(getattr(vote, f"copy{index}_q").value) for index in range(3)]
    assert values == [values[0]] * 3 and not values[0] & GOOD_TRAFFIC_BIT, values
    await Timer(1, unit="ns")
    vote.copy1_q.value = values[0] | GOOD_TRAFFIC_BIT
    await env.run(BLOCK_PERIOD)
    assert int(dut.accept_messages.value) == 0, "messages accepted before a good flit"
    assert STATUS.get(env.status(), "session_confirmed") == 0
    env.suppress_traffic_to_dut = False
    await env.run(BLOCK_PERIOD)
    assert int(dut.accept_messages.value) == 1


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
        testcase=[
            "vote_upsets_while_up",
            "degrade_count_upset",
            "link_up_copy",
            "retrain_copy",
            "mode_copy",
            "degrade_event_copy",
            "far_state_copy",
            "lane_good_copy",
            "escalate_copy",
            "fatal_copy",
            "far_valid_copy",
            "far_number_copy",
            "hold_empty_copy",
            "drain_count_copy",
            "good_traffic_copy",
        ],
    )


if __name__ == "__main__":
    pytest.main([__file__])
