"""Bring-up of the pair when one side locks late."""

import sys
from pathlib import Path

import cocotb
import pytest

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import modelpath  # noqa: E402,F401

from env import STATE_NAMES, Env, TestFailure  # noqa: E402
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


# pytest entry points

BRINGUP_TESTS = ["bringup_late_far_lock"]


@pytest.mark.parametrize("testcase", BRINGUP_TESTS)
def test_bringup(testcase):
    from test_top import PAIR_SOURCES, run_top

    run_top("top_pair", "um_pair_tb", PAIR_SOURCES, testcase, test_module="test_bringup")
