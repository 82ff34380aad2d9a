"""Bring-up of the pair when one side locks late or the two ends allow different lanes."""

import os
import sys
from pathlib import Path

import cocotb
import pytest

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import modelpath  # noqa: E402,F401

from env import REG_CTRL, STATE_NAMES, Env, TestFailure  # noqa: E402
from test_param_block import (  # noqa: E402
    STATE_EXCHANGE,
    STATE_LOCK,
    expect_x4,
    field,
    is_block,
    state_path,
    traffic_round,
    wait_state,
)
from test_top import SEED  # noqa: E402

BLOCK_PERIOD = 1025


class BlockStates:
    """State field of the alignment blocks sent into one channel direction, with the cycle of each."""

    def __init__(self, env, direction):
        self.seen = []
        original = direction.push

        def push(words, idle):
            cycle = original(words, idle)
            for lane in range(4):
                if not idle >> lane & 1 and is_block(words[lane]):
                    self.seen.append((env.cycle, field(words[lane], "state")))
                    break
            return cycle

        direction.push = push


# Margin from a block entering the channel to the far link manager acting on it: the channel
# latency, the 18-cycle capture window and a few registers
BLOCK_REACH = 100


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def bringup_late_far_lock(dut):
    """B is held in lock while A is in exchange, by breaking every block from A to B. Once the blocks
    are healed, B locks and spends one block period in exchange, so A completes its exchange on B's
    exchange and check blocks while the last state that two of B's blocks agreed on is lock. A must
    go from check to up without returning to lock or exchange, and traffic must pass at x4."""
    env = Env(dut, mode="pair", seed=SEED + 60)
    a_blocks = BlockStates(env, env.ab)
    b_blocks = BlockStates(env, env.ba)
    await env.start(max_cycles=60_000)
    for lane in range(4):
        env.ab.corrupt_blocks(lane)
    await wait_state(env, env.a, (STATE_EXCHANGE,), 15_000, "A in exchange")
    await env.cycles(3 * BLOCK_PERIOD)
    a = await env.a.status()
    b = await env.b.status()
    if a["state"] != STATE_EXCHANGE or b["state"] != STATE_LOCK:
        raise TestFailure(f"A in {STATE_NAMES[a['state']]} and B in {STATE_NAMES[b['state']]}, expected exchange and lock")

    healed = env.cycle
    for lane in range(4):
        env.ab.heal_blocks(lane)
    path = await state_path(env, env.a, 20_000)
    up = env.cycle
    names = [name for _, name, _ in path]
    dut._log.info(f"A's states after the blocks were healed: {path}")
    b_seen = [(when, STATE_NAMES[state]) for when, state in b_blocks.seen if when >= healed]
    dut._log.info(f"B's blocks since then: {b_seen}")

    # The case needs B's lock blocks, one exchange block and then check blocks
    b_states = [name for _, name in b_seen]
    if b_states.count("exchange") != 1 or "check" not in b_states:
        raise TestFailure(f"B's blocks went {b_states}, expected one period in exchange, then check")
    b_check = next(when for when, name in b_seen if name == "check")

    # A leaves exchange on B's first check block. A check of a few cycles can fall between two
    # STATUS reads, so A's own blocks are watched too.
    if "check" not in names:
        env.fail(f"A went {' -> '.join(names)} without a check")
    elif names[names.index("check") :] != ["check", "up"]:
        env.fail(f"A went {' -> '.join(names)}, expected check then up")
    a_after = [(when, STATE_NAMES[state]) for when, state in a_blocks.seen if b_check + BLOCK_REACH <= when < up]
    dut._log.info(f"A's blocks from B's first check block on: {a_after}")
    if any(name in ("lock", "exchange") for _, name in a_after):
        env.fail(f"A's blocks after B's first check block show {a_after}, expected check or up only")
    dut._log.info(f"A up {up - b_check} cycles after B's first check block")

    took = await env.wait_up_both(limit=10_000)
    dut._log.info(f"both up and confirmed {took} cycles after A went up")
    await expect_x4(env, "late far lock")
    await traffic_round(env, "late far lock")
    dut._log.info(env.summary())
    env.check()


# CTRL values: A's restart with every lane allowed, and B's ENABLE with lanes 1-2
CTRL_RESTART_A = 0xF3
CTRL_LANES_B = 0x61
B_LANES = 0x6
# Offsets of the second restart from A's block position, 8 cycles apart
RESTART_OFFSETS = [int(value) for value in os.environ.get("UM_RESTART_OFFSETS", "").split()] or list(
    range(-64, 72, 8)
)
# Training from a restart with one lane each way takes about four block periods in lock, two in
# exchange and the check, so 30,000 cycles is several tries
RESTART_UP_LIMIT = 30_000


class RestartTimer:
    """Lands a CTRL.RESTART write on A at a chosen cycle. A's state, probed inside the instance, gives
    the cycle in which the write took effect, and the first write measures the APB latency."""

    def __init__(self, env):
        self.env = env
        self.state = env.dut.u_link_a.u_link_manager.state
        self.latency = None

    async def restart(self, when=None):
        env = self.env
        if when is not None and self.latency is not None:
            if when - self.latency < env.cycle:
                raise TestFailure(f"restart at cycle {when} is too close to cycle {env.cycle}")
            await env.cycles(when - self.latency - env.cycle)
        start = env.cycle
        cocotb.start_soon(env.a.write(REG_CTRL, CTRL_RESTART_A))
        while self.state.value.to_unsigned() != STATE_LOCK:
            await env.cycles(1)
        landed = env.cycle
        if self.latency is None:
            self.latency = landed - start
        return landed


async def up_at_one_lane(env, label):
    """Both sides up at x1, each on the lane that the other receives on, and on a lane that both ends'
    CTRL.LANES allow (lane 1 or 2)."""
    a = await env.a.status()
    b = await env.b.status()
    env.dut._log.info(f"{label}: A {a}, B {b}")
    if (a["tx_width"], a["rx_width"], b["tx_width"], b["rx_width"]) != (1, 1, 1, 1):
        env.fail(f"{label}: widths A tx x{a['tx_width']} rx x{a['rx_width']}, B tx x{b['tx_width']} rx "
                 f"x{b['rx_width']}, expected x1")
        return
    if a["rx_map"] != b["tx_map"] or b["rx_map"] != a["tx_map"]:
        env.fail(f"{label}: A sends on {a['tx_map']} and receives on {a['rx_map']}, B sends on {b['tx_map']} "
                 f"and receives on {b['rx_map']}")
    for side, status in (("A", a), ("B", b)):
        lane = status["tx_map"][0]
        if not B_LANES >> lane & 1:
            env.fail(f"{label}: {side} sends on lane {lane}, outside B's CTRL.LANES {B_LANES:#x}")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def bringup_far_lanes_narrower(dut):
    """A allows every lane and B only lanes 1 and 2, over a channel that delivers all four lanes each
    way. The link is up at x4 when B's CTRL.LANES is written, and A is restarted. Lanes 0 and 3 are
    still locked at A from B's x4 blocks when A's lock ends. A is then restarted again, at each of 17
    offsets 8 cycles apart around its block position. After every restart both sides must come up,
    within a few tries, at x1 on a lane that both ends allow."""
    env = Env(dut, mode="pair", seed=SEED + 61)
    a_blocks = BlockStates(env, env.ab)
    await env.start(max_cycles=120_000 + len(RESTART_OFFSETS) * 40_000)
    await env.wait_up_both(limit=25_000)
    await expect_x4(env, "before the restarts")
    await traffic_round(env, "x4")

    await env.b.write(REG_CTRL, CTRL_LANES_B)
    timer = RestartTimer(env)
    landed = await timer.restart()
    took = await env.wait_up_both(limit=RESTART_UP_LIMIT)
    dut._log.info(f"first restart at cycle {landed}, up {took} cycles later")
    await up_at_one_lane(env, "after the first restart")
    await traffic_round(env, "after the first restart")

    for offset in RESTART_OFFSETS:
        block = max(when for when, _ in a_blocks.seen) + 2 * BLOCK_PERIOD
        landed = await timer.restart(block + offset)
        try:
            took = await env.wait_up_both(limit=RESTART_UP_LIMIT)
        except TestFailure as error:
            a = await env.a.lane_status()
            raise TestFailure(
                f"restart {landed - block:+d} cycles from A's block: {error} (A's LANE_STATUS {a})"
            ) from None
        dut._log.info(f"restart {landed - block:+d} cycles from A's block, up {took} cycles later")
        await up_at_one_lane(env, f"restart at {offset:+d}")
    await traffic_round(env, "after the restarts")
    dut._log.info(env.summary())
    env.check()


# pytest entry points

BRINGUP_TESTS = ["bringup_late_far_lock", "bringup_far_lanes_narrower"]


@pytest.mark.parametrize("testcase", BRINGUP_TESTS)
def test_bringup(testcase):
    from test_top import PAIR_SOURCES, run_top

    run_top("top_pair", "um_pair_tb", PAIR_SOURCES, testcase, test_module="test_bringup")
