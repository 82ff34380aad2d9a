"""Start-up of the pair from random reset tree flops over many simulator seeds, checkers on."""

import sys
from pathlib import Path

import cocotb
import pytest

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import modelpath  # noqa: E402,F401

from env import Env  # noqa: E402

SEED = 17
IDLE_CYCLES = 300
# Many of these seeds start some unit's reset flop low and the top flop high, which resets
# that unit at the first edge and releases it at the second beside neighbours in random state
START_SEEDS = list(range(1, 21))


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def reset_start_idle(dut):
    """Both sides start from random state, are held in reset from the first edge and then idle.

    Every bound checker must stay quiet, and each must arm, or the run ends with an error.
    """
    env = Env(dut, mode="pair", seed=SEED)
    await env.start()
    await env.cycles(IDLE_CYCLES)
    env.check()


# pytest entry points

@pytest.mark.parametrize("seed", START_SEEDS)
def test_reset_start(seed):
    from test_top import PAIR_SOURCES, run_top

    run_top("top_pair", "um_pair_tb", PAIR_SOURCES, "reset_start_idle", {"UM_START_SEED": str(seed)},
            test_module="test_reset_start", seed=seed)
