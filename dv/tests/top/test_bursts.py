"""Bit bursts on one lane at x4, x2 and x1: 17 bits at any offset, wider bursts only byte-aligned."""

import sys
from pathlib import Path

import cocotb
import pytest

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import modelpath  # noqa: E402,F401

from channel import apply_flit_pattern  # noqa: E402
from env import Env, TestFailure  # noqa: E402
from model import flit  # noqa: E402
from model.flit import TYPE_PAYLOAD  # noqa: E402
from test_lane_errors import deltas, lane_counts  # noqa: E402
from test_top import SEED, log_payloads  # noqa: E402

FLIT_BITS = 256 * 8
# New payload flits left clean after a burst that loses its flit, so that each loss is NAKed and
# replayed on its own and the hold buffer stays far from full
GAP_AFTER_LOSS = 12


def burst_pattern(width, slot, first_bit, length):
    """Flit error pattern of `length` flipped bits on active slot `slot`, from bit `first_bit` of
    the slot's bit stream in this flit (lane byte b holds stream bits 8b to 8b + 7)."""
    stream = ((1 << length) - 1) << first_bit
    lane_bytes = stream.to_bytes(FLIT_BITS // (8 * width), "little")
    pattern = bytearray(256)
    pattern[slot::width] = lane_bytes
    return bytes(pattern)


def sweep_17(width, step):
    """17-bit bursts on every slot, `step` bits apart, so every bit phase and byte position meet."""
    lane_bits = FLIT_BITS // width
    return [(slot, first, 17, "good") for slot in range(width) for first in range(0, lane_bits - 17 + 1, step)]


def wide_cases(width, slots):
    """24-bit bursts at every bit phase, 18 to 23-bit bursts from the last bit of a byte, and
    byte-aligned 24-bit bursts at three byte positions."""
    cases = []
    for slot in slots:
        base = 8 * (3 + 5 * slot)
        for phase in range(1, 8):
            cases.append((slot, base + 8 * phase + phase, 24, "bad"))
        for length in range(18, 24):
            cases.append((slot, base + 8 * (9 + length) + 7, length, "bad"))
        for byte in range(3):
            cases.append((slot, base + 8 * (40 + byte), 24, "good"))
    return cases


class BurstInjector:
    """Places each burst on one new payload flit A->B and adds up what the model says B must count.
    A case marked good must be corrected by the model and bad must be rejected, so a case that stops
    doing what the specification says fails instead of passing quietly."""

    def __init__(self, env, cases):
        self.env = env
        self.queue = list(cases)
        self.wait = 0
        self.placed = []  # (seq, slot, first bit, length, verdict)
        self.expected = {
            "UNCORRECTABLE": 0,
            "CRC_ERRORS": 0,
            "LANE_CORRECTED": [0] * 4,
            "LANE_UNCORRECTABLE": [0] * 4,
        }

    @property
    def done(self):
        return not self.queue

    def __call__(self, monitor, info):
        parsed = info["parsed"]
        if not self.queue or parsed.flit_type != TYPE_PAYLOAD or parsed.seq != monitor.next_seq:
            return
        if self.wait:
            self.wait -= 1
            return
        slot, first, length, wanted = self.queue.pop(0)
        lane_map = list(info["active"])
        pattern = burst_pattern(len(lane_map), slot, first, length)
        apply_flit_pattern(monitor, info, pattern)
        judged = flit.judge_lanes(parsed.raw, pattern, lane_map)
        verdict = "good" if judged.judgement.good else "bad"
        if verdict != wanted:
            self.env.fail(
                f"{length}-bit burst from bit {first} of slot {slot} at x{len(lane_map)}: the model judges "
                f"the flit {verdict} ({judged.codewords}), the specification makes it {wanted}"
            )
        counts = judged.counters()
        self.expected["UNCORRECTABLE"] += counts["UNCORRECTABLE"]
        self.expected["CRC_ERRORS"] += counts["CRC_ERRORS"]
        for lane in range(4):
            self.expected["LANE_CORRECTED"][lane] += counts["LANE_CORRECTED"][lane]
            self.expected["LANE_UNCORRECTABLE"][lane] += counts["LANE_UNCORRECTABLE"][lane]
        self.placed.append((parsed.seq, slot, first, length, verdict))
        if verdict == "bad":
            self.wait = GAP_AFTER_LOSS


async def run_bursts(dut, cases, seed, width, rx_map, setup=None):
    env = Env(dut, mode="pair", seed=seed)
    if setup is not None:
        setup(env)
    await env.start(max_cycles=400_000)
    took = await env.wait_up_both(limit=30_000)
    dut._log.info(f"link up with a confirmed session after {took} cycles")
    status = await env.b.status()
    if status["rx_width"] != width or status["rx_map"] != rx_map:
        raise TestFailure(f"B receives at x{status['rx_width']} on {status['rx_map']}, expected x{width} on {rx_map}")

    before_b = await lane_counts(env.b)
    before_a = await lane_counts(env.a)
    bad_before = env.mon_ab.counts["bad"]
    gobacks_before = env.mon_ba.counts["gobacks"]
    sent = log_payloads(env.mon_ab)
    injector = BurstInjector(env, cases)
    env.mon_ab.policies.append(injector)
    start = env.cycle
    while not injector.done and not env.failures:
        if env.cycle - start > 300_000:
            raise TestFailure(f"only {len(injector.placed)} of {len(cases)} bursts placed in 300,000 cycles")
        await env.traffic(env.a, 8, sizes=(256, 512))
        await env.traffic(env.b, 1)
        await env.cycles(1500)
    await env.drain(limit=100_000)

    seen_b = deltas(await lane_counts(env.b), before_b)
    seen_a = deltas(await lane_counts(env.a), before_a)
    losses = sum(1 for *_, verdict in injector.placed if verdict == "bad")
    dut._log.info(f"x{width}: {len(injector.placed)} bursts placed, {losses} of them lose their flit")
    dut._log.info(f"B expected {injector.expected}")
    dut._log.info(f"B counted  {seen_b}")
    for name, wanted in injector.expected.items():
        if seen_b[name] != wanted:
            env.fail(f"B {name} went up by {seen_b[name]}, the model expects {wanted}")
    quiet = {"UNCORRECTABLE": 0, "CRC_ERRORS": 0, "LANE_CORRECTED": [0] * 4, "LANE_UNCORRECTABLE": [0] * 4}
    if seen_a != quiet:
        env.fail(f"A counts {seen_a} with a clean channel towards it")
    bad = env.mon_ab.counts["bad"] - bad_before
    if bad != losses:
        env.fail(f"the monitor saw {bad} bad flits A->B, the bursts make {losses}")

    for seq, slot, first, length, verdict in injector.placed:
        copies = sent.count(seq)
        if verdict == "good" and copies != 1:
            env.fail(f"flit {seq} with a corrected {length}-bit burst from bit {first} of slot {slot} sent {copies} times")
        if verdict == "bad" and copies < 2:
            env.fail(f"flit {seq} lost to a {length}-bit burst from bit {first} of slot {slot} was not replayed")
    gobacks = env.mon_ba.counts["gobacks"] - gobacks_before
    if gobacks:
        env.fail(f"B sent {gobacks} go-back NAKs for single lost flits")
    dut._log.info(env.summary())
    env.check()


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def bursts_wide_x4(dut):
    """At x4, every 24-bit burst that is not byte-aligned and every 18 to 23-bit burst from the last
    bit of a byte loses its flit, which is NAKed and replayed selectively. Byte-aligned 24-bit bursts
    are corrected."""
    await run_bursts(dut, wide_cases(4, range(4)), SEED + 70, 4, [0, 1, 2, 3])


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def bursts_x2(dut):
    """A->B lane 0 dead, so B receives at x2 on lanes 2-3. 17-bit bursts 25 bits apart on both slots
    are corrected with no replay, and the wide bursts of x4 behave as there."""

    def setup(env):
        env.ab.kill(0)

    await run_bursts(dut, sweep_17(2, 25) + wide_cases(2, [1]), SEED + 71, 2, [2, 3], setup=setup)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def bursts_x1(dut):
    """A->B lanes 0-2 dead, so B receives at x1 on lane 3. 17-bit bursts 25 bits apart are corrected
    with no replay, and the wide bursts of x4 behave as there."""

    def setup(env):
        for lane in (0, 1, 2):
            env.ab.kill(lane)

    await run_bursts(dut, sweep_17(1, 25) + wide_cases(1, [0]), SEED + 72, 1, [3], setup=setup)


# pytest entry points

BURST_TESTS = ["bursts_wide_x4", "bursts_x2", "bursts_x1"]


@pytest.mark.parametrize("testcase", BURST_TESTS)
def test_bursts(testcase):
    from test_top import PAIR_SOURCES, run_top

    run_top("top_pair", "um_pair_tb", PAIR_SOURCES, testcase, test_module="test_bursts")
