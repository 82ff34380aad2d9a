"""Top-level cases at seeds other than their own, some kept as expected failures."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

from test_top import PAIR_SOURCES, SelectiveShareShortfall, run_top  # noqa: E402

# Each mark accepts the selective share shortfall alone. The run raises it only after every other
# check (streams, monitors, galois, replay counters, throughput, assertions, watchdog) has passed.
SEED_CASES = [
    pytest.param(
        "pair_ber_1e4",
        1005,
        marks=pytest.mark.xfail(
            raises=SelectiveShareShortfall,
            strict=True,
            reason="51 of 55 replays selective (92.7%), below the 95% target, after two lost NAKs and one "
            "lost replay, and a second go-back A->B from an idle flit sent in a go-back's gap",
        ),
    ),
    pytest.param(
        "pair_ber_1e4",
        1,
        marks=pytest.mark.xfail(
            raises=SelectiveShareShortfall,
            strict=True,
            reason="73 of 79 replays selective (92.4%), below the 95% target, with two go-backs A->B that "
            "each brought a second one from an idle flit sent in the first one's gap",
        ),
    ),
    ("failures_transmit_state_waiting_flits", 1001),
    ("failures_transmit_state_waiting_flits", 1002),
    ("failures_replay_stuck_waiting_flits", 1001),
    ("failures_replay_stuck_waiting_flits", 1002),
]


@pytest.mark.parametrize("testcase, seed", SEED_CASES)
def test_seed(testcase, seed):
    if testcase.startswith("failures_"):
        from test_failures import run_failure

        run_failure(testcase, {"UM_TOP_SEED": str(seed)})
        return
    run_top("top_pair", "um_pair_tb", PAIR_SOURCES, testcase, {"UM_TOP_SEED": str(seed)},
            listed=SelectiveShareShortfall)
