"""Restarts of A while the far end B allows fewer lanes: training ends up at every phase of A's blocks."""

import os
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import modelpath  # noqa: E402,F401

from env import REG_CTRL, STATE_NAMES, Env, TestFailure  # noqa: E402
from model.lanes import BLOCK_MARKER, BLOCK_PERIOD, AlignBlock  # noqa: E402
from test_top import SEED  # noqa: E402

CTRL_RESTART = 0xF3
# ENABLE with LANES 0x6: B receives and, outside check and up, sends on lanes 1 and 2 only
CTRL_B_LANES_12 = 0x61
B_LANES = (1, 2)
STATE_UP = 4
# Two instances come up within 25,000 cycles with every lane working (interface, PHY)
TRAINING_BOUND = 25_000
PHASE_STEP = 8
PHASES = list(range(-8 * PHASE_STEP, 8 * PHASE_STEP + 1, PHASE_STEP))
PHASE = int(os.environ.get("UM_RESTART_PHASE", "0"))
# lead time from choosing the block to the write, so that the write is never late
WRITE_LEAD = 200


class BlockWatch:
    """A's transmit blocks: the cycle of the last one, and each change of state or advertised mask."""

    def __init__(self, env):
        self.env = env
        self.last_block = None
        self.history = []  # (cycle, state, lane_good)
        monitor = env.mon_ab
        observe = monitor.observe

        def watched(words, idle, cycle):
            observe(words, idle, cycle)
            for lane in range(4):
                word = words[lane]
                if idle >> lane & 1 or word & 0xFFFFFF != BLOCK_MARKER or not AlignBlock.valid(word):
                    continue
                block = AlignBlock.decode(word)
                self.last_block = env.cycle
                key = (block.state, block.lane_good)
                if not self.history or self.history[-1][1:] != key:
                    self.history.append((env.cycle, *key))
                break

        monitor.observe = watched

    def since(self, cycle):
        return [entry for entry in self.history if entry[0] >= cycle]


def describe(history):
    return ", ".join(f"{STATE_NAMES[state]} {good:#x}" for _, state, good in history)


async def write_at(env, side, address, value, cycle):
    """An APB write whose first access cycle is `cycle`, driven on the bus directly."""
    dut = env.dut
    bus = side.apb.bus
    while env.cycle < cycle - 1:
        await FallingEdge(dut.clk)
    if env.cycle != cycle - 1:
        raise TestFailure(f"write for cycle {cycle} set up late, in cycle {env.cycle}")
    bus.psel.value = 1
    bus.penable.value = 0
    bus.pwrite.value = 1
    bus.paddr.value = address
    bus.pwdata.value = value
    bus.pstrb.value = 0xF
    await FallingEdge(dut.clk)
    bus.penable.value = 1
    access = env.cycle
    while True:
        await ReadOnly()
        ready = int(bus.pready.value)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        if ready:
            break
    bus.psel.value = 0
    bus.penable.value = 0
    bus.pwrite.value = 0
    bus.pstrb.value = 0
    return access


async def up_within(env, watch, since, label):
    """Polls STATUS until both sides are up with a confirmed session, at most TRAINING_BOUND cycles
    after `since`, and returns the cycles taken."""
    while True:
        a = await env.a.status()
        b = await env.b.status()
        took = env.cycle - since
        if a["state"] == STATE_UP and b["state"] == STATE_UP and a["confirmed"] and b["confirmed"]:
            return took
        if took > TRAINING_BOUND:
            history = watch.since(since)
            checks = sum(1 for _, state, _ in history if STATE_NAMES[state] == "check")
            raise TestFailure(
                f"{label}: not up within {TRAINING_BOUND} cycles (A {STATE_NAMES[a['state']]}, "
                f"B {STATE_NAMES[b['state']]}), A's blocks went through check {checks} times: "
                f"{describe(history)}"
            )
        await env.cycles(64)


async def check_x1(env, label):
    """Both sides at x1, on maps that agree, with A sending on a lane that B allows."""
    a = await env.a.status()
    b = await env.b.status()
    env.log.info(f"{label}: A tx {a['tx_map']} rx {a['rx_map']}, B tx {b['tx_map']} rx {b['rx_map']}")
    widths = (a["tx_width"], a["rx_width"], b["tx_width"], b["rx_width"])
    if widths != (1, 1, 1, 1):
        env.fail(f"{label}: widths A tx/rx x{widths[0]}/x{widths[1]}, B x{widths[2]}/x{widths[3]}, expected x1")
        return
    if a["tx_map"] != b["rx_map"] or b["tx_map"] != a["rx_map"]:
        env.fail(
            f"{label}: lane maps disagree: A tx {a['tx_map']} rx {a['rx_map']}, B tx {b['tx_map']} rx {b['rx_map']}"
        )
    if a["tx_map"][0] not in B_LANES:
        env.fail(f"{label}: A sends on lane {a['tx_map'][0]}, outside B's CTRL.LANES")


async def traffic_both(env, count):
    await env.traffic(env.a, count, sizes=(64, 256))
    await env.traffic(env.b, count, sizes=(64, 256))
    await env.drain(limit=40_000)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def restart_lane_masks(dut):
    """A allows all four lanes and B, after the link is up at x4, only lanes 1 and 2. A is restarted and
    comes up at x1, and after traffic A is restarted again with the CTRL write in cycle UM_RESTART_PHASE
    of A's block period. Each time both sides are up at x1 within the training bound, and the traffic
    after it is intact."""
    env = Env(dut, mode="pair", seed=SEED + 401)
    watch = BlockWatch(env)
    await env.start(max_cycles=150_000)
    took = await up_within(env, watch, env.cycle, "bring-up")
    dut._log.info(f"up {took} cycles after the checks began")
    for side in (env.a, env.b):
        status = await side.status()
        if (status["tx_width"], status["rx_width"]) != (4, 4):
            raise TestFailure(f"{side.name} at tx x{status['tx_width']} rx x{status['rx_width']} before the restarts")

    await env.b.write(REG_CTRL, CTRL_B_LANES_12)
    first = env.cycle
    await env.a.write(REG_CTRL, CTRL_RESTART)
    took = await up_within(env, watch, first, "first restart of A")
    dut._log.info(f"first restart: up {took} cycles after the write, A's blocks {describe(watch.since(first))}")
    await check_x1(env, "first restart")
    await traffic_both(env, 2)

    block = watch.last_block
    target = block + PHASE
    while target < env.cycle + WRITE_LEAD:
        target += BLOCK_PERIOD
    access = await write_at(env, env.a, REG_CTRL, CTRL_RESTART, target)
    dut._log.info(f"second restart: write in cycle {access}, A's block in cycle {block}, phase {PHASE}")
    took = await up_within(env, watch, access, f"second restart of A at phase {PHASE}")
    dut._log.info(f"second restart: up {took} cycles after the write, A's blocks {describe(watch.since(access))}")
    await check_x1(env, f"second restart at phase {PHASE}")
    await traffic_both(env, 1)
    dut._log.info(env.summary())
    env.check()


# pytest entry points

@pytest.mark.parametrize("phase", PHASES)
def test_restart_lane_masks(phase):
    from test_top import PAIR_SOURCES, run_top

    run_top("top_pair", "um_pair_tb", PAIR_SOURCES, "restart_lane_masks", {"UM_RESTART_PHASE": str(phase)},
            test_module="test_restart_lane_masks")
