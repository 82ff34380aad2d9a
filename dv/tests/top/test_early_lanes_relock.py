"""Two early receive lanes die in check and relock with a large deskew delay."""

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
from test_top import SEED  # noqa: E402

# first logical lane of the early pair (0 or 2), and whether B->A is wired reversed
EARLY = int(os.environ.get("UM_EARLY_PAIR", "2"))
REVERSED = os.environ.get("UM_EARLY_REVERSED", "0") == "1"
CASES = {
    (0, False): [(16, ("valid", "detect"), 1200), (13, ("noise",), 1600)],
    (0, True): [(12, ("zero",), 2000), (15, ("valid", "detect"), 1500)],
    (2, False): [(14, ("valid", "detect"), 1800), (16, ("zero",), 1300)],
    (2, True): [(13, ("valid", "detect"), 2000), (12, ("noise",), 1400)],
}[(EARLY, REVERSED)]
# channel skew of the late pair, the specification's limit
LATE_SKEW = 16
CTRL_RETRAIN = 0xF5
STATE_LOCK = 1
STATE_CHECK = 3


class SetupError(TestFailure):
    pass


def set_skew(direction, lane, skew):
    """Move the delay of a dead lane. The words already on it are never delivered as data."""
    line = direction.lines[lane]
    target = direction.latency + skew
    while len(line) < target:
        line.append((0, 1))
    while len(line) > target:
        line.pop()
    direction.skew[lane] = skew


async def wait_state(env, side, state, limit, what):
    start = env.cycle
    while (await side.status())["state"] != state:
        if env.cycle - start > limit:
            raise SetupError(f"setup: {what} not seen within {limit} cycles")
        await env.cycles(2)
    return env.cycle


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def early_lanes_relock(dut):
    """B->A lanes EARLY and EARLY + 1 arrive 12 to 16 cycles ahead of the other two. After CTRL.RETRAIN
    of A the two early lanes die while A is in check (receive valid and signal detect low, zero words
    or noise), A returns to lock, and the lanes come back 1,200 to 2,000 cycles later. They relock on
    B's blocks, and A goes through exchange and check with the early lanes at their full deskew
    delay. No bound assertion may fire, the link must come up at x4 and traffic after it must arrive
    intact. The channel gives the early lanes each case's skew as they come back."""
    early = (EARLY, EARLY + 1)
    first_skew = CASES[0][0]
    skew_ba = tuple(LATE_SKEW - first_skew if lane in early else LATE_SKEW for lane in range(4))
    env = Env(dut, mode="pair", seed=SEED + 760 + EARLY + REVERSED, skew=((0, 0, 0, 0), skew_ba),
              reversed_lanes=(False, REVERSED))
    await env.start(max_cycles=80_000)
    await env.wait_up_both(limit=30_000)

    for skew, how, delay in CASES:
        wiring = " reversed" if REVERSED else ""
        label = f"lanes {early} {skew} cycles early{wiring}, {'/'.join(how)}, back after {delay}"
        await env.a.write(REG_CTRL, CTRL_RETRAIN)
        await wait_state(env, env.a, STATE_CHECK, 15_000, f"{label}: A in check after CTRL.RETRAIN")
        for lane in early:
            env.ba.kill(lane, how)
        died = env.cycle
        lock = await wait_state(env, env.a, STATE_LOCK, 6_000, f"{label}: A back in lock")
        await env.cycles(delay)
        for lane in early:
            set_skew(env.ba, lane, LATE_SKEW - skew)
            env.ba.revive(lane)
        back = env.cycle
        took = await env.wait_up_both(limit=30_000)
        dut._log.info(f"{label}: lanes dead at {died}, A back in lock at {lock}, lanes back at {back}, up {took} cycles later")
        for side in (env.a, env.b):
            status = await side.status()
            if (status["state"], status["tx_width"], status["rx_width"]) != (4, 4, 4):
                env.fail(
                    f"{label}: {side.name} is {STATE_NAMES[status['state']]} at tx x{status['tx_width']} "
                    f"rx x{status['rx_width']}, expected up at x4"
                )
        await env.traffic(env.a, 3, sizes=(64, 512))
        await env.traffic(env.b, 3, sizes=(64, 512))
        await env.drain(limit=20_000)
    dut._log.info(env.summary())
    env.check()


@pytest.mark.parametrize("early, wiring", [(0, "straight"), (0, "reversed"), (2, "straight"), (2, "reversed")])
def test_early_lanes_relock(early, wiring):
    from test_top import PAIR_SOURCES, run_top

    run_top(
        "top_pair",
        "um_pair_tb",
        PAIR_SOURCES,
        "early_lanes_relock",
        {"UM_EARLY_PAIR": str(early), "UM_EARLY_REVERSED": str(int(wiring == "reversed"))},
        test_module="test_early_lanes_relock",
    )
