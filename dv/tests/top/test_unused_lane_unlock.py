"""A locked receive lane outside the active set unlocks under traffic."""

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import modelpath  # noqa: E402,F401

from channel import apply_flit_pattern  # noqa: E402
from env import REG_CTRL, REG_LANE_CORRECTED, Env, TestFailure  # noqa: E402
from model.flit import TYPE_PAYLOAD  # noqa: E402
from test_top import SEED  # noqa: E402

# cycles by which A->B lane 2 runs ahead of lanes 0, 1 and 3
LEAD = int(os.environ.get("UM_UNUSED_LANE_LEAD", "3"))
# CTRL of A: LANES 0x7, ENABLE and RESTART, so that its next lock allows lanes 0-2 only
CTRL_LANES_012_RESTART = 0x73
UNUSED_LANE = 2
FLIT_BYTES = 256


class SetupError(TestFailure):
    pass


class OneByteErrors:
    """Puts one correctable byte error into every A->B payload flit and counts the flits and, per logical
    lane, the bytes that B must correct in them."""

    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.flits = 0
        self.corrected = [0, 0, 0, 0]

    def __call__(self, monitor, info):
        if info["parsed"].flit_type != TYPE_PAYLOAD:
            return
        position = self.rng.randrange(FLIT_BYTES)
        pattern = bytearray(FLIT_BYTES)
        pattern[position] = self.rng.randrange(1, 256)
        apply_flit_pattern(monitor, info, bytes(pattern))
        active = info["active"]
        self.corrected[active[position % len(active)]] += 1
        self.flits += 1


async def lane_corrected(side):
    return [await side.read(REG_LANE_CORRECTED + 4 * lane) for lane in range(4)]


async def feed(env, side, running):
    while running[0]:
        for msg_class in range(4):
            while side.sources[msg_class].count() < 4:
                size = 4 * env.rng.randint(16, 128)
                env.send(side, msg_class, env.rng.randbytes(size))
        await env.cycles(16)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def unused_lane_unlock(dut):
    """A allows lanes 0-2 and B all four, so the link trains at x2 on lanes 0-1 and B's lane 2 is locked
    but not active. A idles lane 2 from check on, and B's lane 2 unlocks after LIMITS.LOCK_MISS missed
    blocks while A->B payload traffic flows, with lane 2 LEAD cycles ahead of lanes 0 and 1. Every
    payload flit carries one correctable byte error. The unlock must not stop delivery: B must judge
    every good payload flit that arrived (FLITS_RECEIVED + DUPLICATES + HOLD_OVERFLOWS), count every
    corrected byte in LANE_CORRECTED of its lane and send no NAK."""
    env = Env(dut, mode="pair", seed=SEED + 720 + LEAD, skew=((LEAD, LEAD, 0, LEAD), (0, 0, 0, 0)))
    await env.start(max_cycles=60_000)
    await env.a.write(REG_CTRL, CTRL_LANES_012_RESTART)
    took = await env.wait_up_both(limit=40_000)
    dut._log.info(f"up {took} cycles after A's restart with lane 2 {LEAD} cycles ahead")

    for side in (env.a, env.b):
        status = await side.status()
        if (status["tx_width"], status["rx_width"], status["tx_map"], status["rx_map"]) != (2, 2, [0, 1], [0, 1]):
            raise SetupError(f"setup: {side.name} is up with {status}, expected x2 on lanes 0-1 both ways")
    lanes = await env.b.lane_status()
    if not lanes["locked"] >> UNUSED_LANE & 1:
        raise SetupError(f"setup: B's lane {UNUSED_LANE} is not locked at link-up ({lanes})")

    before = await env.b.counters()
    corrected_before = await lane_corrected(env.b)
    errors = OneByteErrors(SEED + 721)
    env.mon_ab.policies.append(errors)
    running = [True]
    cocotb.start_soon(feed(env, env.a, running))

    start = env.cycle
    while (await env.b.lane_status())["locked"] >> UNUSED_LANE & 1:
        if env.cycle - start > 12_000:
            raise SetupError(f"setup: B's lane {UNUSED_LANE} still locked 12,000 cycles after link-up")
        await env.cycles(32)
    unlocked = env.cycle
    flits_at_unlock = errors.flits
    await env.cycles(400)
    running[0] = False
    if errors.flits - flits_at_unlock < 20:
        after_unlock = errors.flits - flits_at_unlock
        raise SetupError(f"setup: only {after_unlock} payload flits in the 400 cycles after the unlock")
    await env.drain(limit=30_000)
    await env.cycles(500)

    after = await env.b.counters()
    corrected = [now - then for now, then in zip(await lane_corrected(env.b), corrected_before)]
    delta = {name: after[name] - before[name] for name in after}
    judged = delta["FLITS_RECEIVED"] + delta["DUPLICATES"] + delta["HOLD_OVERFLOWS"]
    dut._log.info(
        f"B's lane {UNUSED_LANE} unlocked at cycle {unlocked}, {errors.flits} payload flits A->B "
        f"({flits_at_unlock} before the unlock); B FLITS_RECEIVED {delta['FLITS_RECEIVED']} DUPLICATES "
        f"{delta['DUPLICATES']} HOLD_OVERFLOWS {delta['HOLD_OVERFLOWS']} NAKS_SENT {delta['NAKS_SENT']}, "
        f"LANE_CORRECTED {corrected} for {errors.corrected}"
    )
    if judged != errors.flits:
        env.fail(
            f"B judged {judged} of the {errors.flits} good payload flits that arrived (FLITS_RECEIVED "
            f"{delta['FLITS_RECEIVED']}, DUPLICATES {delta['DUPLICATES']}, HOLD_OVERFLOWS {delta['HOLD_OVERFLOWS']})"
        )
    if corrected != errors.corrected:
        env.fail(f"B's LANE_CORRECTED0-3 grew by {corrected}, the corrected bytes per lane were {errors.corrected}")
    for name in ("NAKS_SENT", "GOBACKS_SENT", "CRC_ERRORS", "UNCORRECTABLE"):
        if delta[name]:
            env.fail(f"B counts {delta[name]} {name} on a link with correctable errors only")
    if env.mon_ab.counts["replayed"]:
        env.fail(f"A replayed {env.mon_ab.counts['replayed']} flits on a link with correctable errors only")
    dut._log.info(env.summary())
    env.check()


@pytest.mark.parametrize("lead", [2, 3, 4])
def test_unused_lane_unlock(lead):
    from test_top import PAIR_SOURCES, run_top

    run_top(
        "top_pair",
        "um_pair_tb",
        PAIR_SOURCES,
        "unused_lane_unlock",
        {"UM_UNUSED_LANE_LEAD": str(lead)},
        test_module="test_unused_lane_unlock",
    )
