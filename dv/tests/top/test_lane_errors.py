"""Per-lane counts of corrected bytes and rejected flits, against the reference model."""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import modelpath  # noqa: E402,F401

from channel import apply_flit_pattern  # noqa: E402
from env import REG_LANE_CORRECTED, Env, TestFailure  # noqa: E402
from model import flit  # noqa: E402
from model.flit import TYPE_PAYLOAD  # noqa: E402
from test_top import SEED  # noqa: E402

REG_LANE_UNCORRECTABLE = 0x0B0


def with_crc_failure(changed_byte, errors):
    """`errors` on top of a pattern that fails only the CRC."""
    pattern = bytearray(flit.crc_only_pattern(changed_byte))
    for position, value in errors.items():
        pattern[position] ^= value
    return bytes(pattern)


# Each case: name, error pattern for a lane map, verdict and the lanes it must charge or correct.
# The verdict is checked against the model when the case is placed, so a case that stops doing
# what its name says fails the test instead of passing quietly.
X4_CASES = [
    ("burst on lane 2, codeword 1 uncorrectable", lambda m: flit.lane_burst(m, 2, 5, [0x01] * 4), "uncorrectable", (2,)),
    ("burst on lane 0, codeword 0 uncorrectable", lambda m: flit.lane_burst(m, 0, 30, [0x01, 0x40, 0x08, 0x02]), "uncorrectable", (0,)),
    ("bytes 0 and 3 in codeword 0, uncorrectable", lambda m: {0: 0x01, 3: 0x01}, "uncorrectable", ()),
    ("bytes 0 and 3 in codeword 0, miscorrected at byte 6", lambda m: {0: 0x03, 3: 0x05}, "crc", (2,)),
    ("burst on lane 0, miscorrected onto lane 3", lambda m: flit.lane_burst(m, 0, 8, [0x05, 0x01, 0x01, 0x01]), "crc", (0, 3)),
    ("CRC failure, three bytes corrected on lane 3", lambda m: with_crc_failure(12, flit.lane_burst(m, 3, 20, [0x11, 0x22, 0x33])), "crc", (3,)),
    ("three bytes corrected on lane 3", lambda m: flit.lane_burst(m, 3, 40, [0xFF, 0x80, 0x01]), "good", (3,)),
    ("one byte corrected on each of lanes 0 and 2", lambda m: {80: 0x5A, 162: 0xC3}, "good", (0, 2)),
]

X2_CASES = [
    ("burst on lane 3, codeword 2 uncorrectable", lambda m: flit.lane_burst(m, 3, 5, [0x01] * 4), "uncorrectable", (3,)),
    ("bytes 0 and 3 in codeword 0, uncorrectable", lambda m: {0: 0x01, 3: 0x01}, "uncorrectable", ()),
    ("burst on lane 2, miscorrected onto lane 3", lambda m: flit.lane_burst(m, 2, 12, [0x02, 0x01, 0x01, 0x01]), "crc", (2, 3)),
    ("CRC failure, two bytes corrected on lane 2", lambda m: with_crc_failure(12, flit.lane_burst(m, 2, 50, [0x21, 0x12])), "crc", (2,)),
    ("two bytes corrected on lane 3", lambda m: flit.lane_burst(m, 3, 70, [0x0F, 0xF0]), "good", (3,)),
]


def verdict(judged):
    if judged.judgement.uncorrectable:
        return "uncorrectable"
    return "crc" if judged.judgement.crc_error else "good"


class LaneErrorInjector:
    """Places each case on one new payload flit, `spacing` payload flits apart, and adds up what the
    model says the receiver must count."""

    def __init__(self, env, cases, repeats=2, spacing=3):
        self.env = env
        self.queue = [case for _ in range(repeats) for case in cases]
        self.spacing = spacing
        self.wait = 0
        self.armed = False
        self.hits = []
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
        if not self.armed or not self.queue or parsed.flit_type != TYPE_PAYLOAD or parsed.seq != monitor.next_seq:
            return
        if self.wait:
            self.wait -= 1
            return
        name, errors, wanted, lanes = self.queue.pop(0)
        lane_map = list(info["active"])
        pattern = flit.error_pattern(errors(lane_map))
        apply_flit_pattern(monitor, info, pattern)
        judged = flit.judge_lanes(parsed.raw, pattern, lane_map)
        counted = judged.lane_corrected if wanted == "good" else judged.lane_uncorrectable
        touched = tuple(lane for lane in range(4) if counted[lane])
        if verdict(judged) != wanted or touched != lanes:
            self.env.fail(
                f"case '{name}' on lanes {lane_map}: the model gives {verdict(judged)} on lanes {touched} "
                f"({judged.codewords}), the case expects {wanted} on lanes {lanes}"
            )
        counts = judged.counters()
        self.expected["UNCORRECTABLE"] += counts["UNCORRECTABLE"]
        self.expected["CRC_ERRORS"] += counts["CRC_ERRORS"]
        for lane in range(4):
            self.expected["LANE_CORRECTED"][lane] += counts["LANE_CORRECTED"][lane]
            self.expected["LANE_UNCORRECTABLE"][lane] += counts["LANE_UNCORRECTABLE"][lane]
        self.hits.append((parsed.seq, name, judged.codewords))
        self.wait = self.spacing


async def watch_slave_error(side, seen):
    bus = side.apb.bus
    while True:
        await FallingEdge(side.env.dut.clk)
        if bus.psel.value and bus.penable.value and bus.pready.value and bus.pslverr.value:
            seen.append(int(bus.paddr.value))


async def read_or_none(side, address):
    """Read `address`, or None when the RTL answers with PSLVERR because it does not decode it."""
    # the APB master raises a slave error in its own task, which would end the test, so the
    # check is off for this read and the error is watched here instead
    master = side.apb
    seen = []
    watcher = cocotb.start_soon(watch_slave_error(side, seen))
    master.pslverr_present = False
    try:
        value = await side.read(address)
    finally:
        master.pslverr_present = True
        watcher.cancel()
    return None if seen else value


async def lane_counts(side):
    counters = await side.counters()
    return {
        "UNCORRECTABLE": counters["UNCORRECTABLE"],
        "CRC_ERRORS": counters["CRC_ERRORS"],
        "LANE_CORRECTED": [await side.read(REG_LANE_CORRECTED + 4 * lane) for lane in range(4)],
        "LANE_UNCORRECTABLE": [await read_or_none(side, REG_LANE_UNCORRECTABLE + 4 * lane) for lane in range(4)],
    }


def difference(after, before):
    return None if after is None or before is None else after - before


def deltas(after, before):
    return {
        name: [difference(a, b) for a, b in zip(value, before[name])] if isinstance(value, list) else value - before[name]
        for name, value in after.items()
    }


async def run_cases(dut, cases, seed, width, rx_map, setup=None):
    env = Env(dut, mode="pair", seed=seed)
    if setup is not None:
        setup(env)
    await env.start(max_cycles=60_000)
    took = await env.wait_up_both(limit=30_000)
    dut._log.info(f"link up with a confirmed session after {took} cycles")
    status = await env.b.status()
    if status["rx_width"] != width or status["rx_map"] != rx_map:
        raise TestFailure(f"B receives at x{status['rx_width']} on {status['rx_map']}, expected x{width} on {rx_map}")

    before_b = await lane_counts(env.b)
    before_a = await lane_counts(env.a)
    bad_before = env.mon_ab.counts["bad"]
    injector = LaneErrorInjector(env, cases)
    env.mon_ab.policies.append(injector)
    injector.armed = True
    await env.traffic(env.a, 20, sizes=(128, 512))
    await env.traffic(env.b, 4)
    start = env.cycle
    while not injector.done:
        if env.cycle - start > 20_000:
            raise TestFailure(f"only {len(injector.hits)} cases placed in 20,000 cycles")
        await env.cycles(64)
    await env.drain(limit=30_000)

    seen_b = deltas(await lane_counts(env.b), before_b)
    seen_a = deltas(await lane_counts(env.a), before_a)
    for seq, name, codewords in injector.hits:
        dut._log.info(f"flit {seq}: {name}: {codewords}")
    dut._log.info(f"B expected {injector.expected}")
    dut._log.info(f"B counted  {seen_b}")
    dut._log.info(f"A counted  {seen_a}")
    for name, wanted in injector.expected.items():
        if seen_b[name] != wanted:
            env.fail(f"B {name} went up by {seen_b[name]}, the model expects {wanted}")
    quiet = {"UNCORRECTABLE": 0, "CRC_ERRORS": 0, "LANE_CORRECTED": [0] * 4, "LANE_UNCORRECTABLE": [0] * 4}
    if seen_a != quiet:
        env.fail(f"A counts {seen_a} with a clean channel towards it")
    bad = env.mon_ab.counts["bad"] - bad_before
    if bad != injector.expected["UNCORRECTABLE"] + injector.expected["CRC_ERRORS"]:
        env.fail(f"the monitor saw {bad} bad flits, the injected cases make {injector.expected}")
    dut._log.info(env.summary())
    env.check()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def lane_errors_x4(dut):
    """Bursts and double errors on known lanes at x4. Lane 1 carries no error and must count nothing."""
    await run_cases(dut, X4_CASES, SEED + 40, 4, [0, 1, 2, 3])


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def lane_errors_x2(dut):
    """A->B lane 0 dead, so B receives at x2 on lanes 2-3 (slot 0 is lane 2). The same kinds of cases
    as at x4, and nothing counted on lanes 0-1."""

    def setup(env):
        env.ab.kill(0)

    await run_cases(dut, X2_CASES, SEED + 41, 2, [2, 3], setup=setup)


# pytest entry points


LANE_ERROR_TESTS = ["lane_errors_x4", "lane_errors_x2"]


@pytest.mark.parametrize("testcase", LANE_ERROR_TESTS)
def test_lane_errors(testcase):
    from test_top import PAIR_SOURCES, run_top

    run_top("top_pair", "um_pair_tb", PAIR_SOURCES, testcase, test_module="test_lane_errors")
