"""Received link control and E, each with one copy of its vote register flipped in mid-traffic."""

import fcntl

import cocotb
import pytest

from cocotb_run import build_root, run
from rx_model import (
    LC_ACK,
    LC_GOBACK,
    LC_NAK,
    SEQ_SPACE,
    TYPE_IDLE,
    TYPE_PAYLOAD,
    Received,
    make_flit,
)
from test_rx_checker import flit, started
from test_rx_control_upset import copies, tick_with_upset
from test_rx_state_upset import RTL, WRAPPER

SEED = 7373
WATCHDOG_MS = 40
FLITS = 12
UPSET_AFTER = 5
IDLE_EVERY = 4
KINDS = [LC_NAK, LC_ACK, LC_GOBACK]

# Link control bits, lowest first: kind 1:0, seq 11:2, credit c at 12 + 5c
KIND_BIT = 1 << 1
SEQ_TOP_BIT = 1 << 11
CREDIT_SHIFT = 12
CREDIT_WIDTH = 5
LINK_CTRL_WIDTH = 32

# u_received_lc holds {valid, link_ctrl}, u_v0_control {flit_type, link_ctrl} and
# u_v0_flags {valid, judge, up}
RECEIVED_VALID_BIT = 1 << LINK_CTRL_WIDTH
TYPE_HIGH_BIT = 1 << (LINK_CTRL_WIDTH + 1)
FLAG_VALID_BIT = 1 << 2
FLAG_JUDGE_BIT = 1 << 1
FLAG_UP_BIT = 1 << 0

# Flit 5 lost as a bad flit in the case of the up flag
BAD_SEQ = 5

# E moved 16 on
E_FLIP = 1 << 4


def credit_top_bit(lc_class):
    return 1 << (CREDIT_SHIFT + CREDIT_WIDTH * lc_class + CREDIT_WIDTH - 1)


def register(dut, name):
    if name == "u_received_lc":
        return dut.u_dut.u_verdict.u_received_lc
    return getattr(dut.u_dut.u_verdict, name)


def traffic_flit(bench, index, seq):
    """Payload flits with every fourth idle, carrying NAKs, ACKs and go-backs in turn."""
    flit_type = TYPE_IDLE if index % IDLE_EVERY == IDLE_EVERY - 1 else TYPE_PAYLOAD
    kind = KINDS[index % len(KINDS)]
    good = make_flit(bench.rng, flit_type, seq, kind, bench.rng.randrange(SEQ_SPACE))
    return Received(good), flit_type


# Moments, tested after the inputs of a cycle are set


def reporting(bench):
    """The cycle in which a good flit's link control is at the outputs."""
    report = bench.expected_reports.get(bench.cycle)
    return bool(report) and report["rx_lc"] is not None and len(bench.reports) >= UPSET_AFTER


def between_reports(bench):
    """A cycle with nothing to report, after the first link control was reported."""
    return (
        bench.cycle not in bench.expected_reports
        and len(bench.reports) >= UPSET_AFTER
        and bench.reports[-1]["rx_lc"] is not None
    )


def judging_good(bench):
    """The V1 cycle of a good idle or payload flit, judged with the link up."""
    entry = bench.v1.get(bench.cycle)
    if not entry or len(bench.reports) < UPSET_AFTER:
        return False
    received, judged, _ = entry
    good = received.crc_ok and not received.uncorrectable
    return judged and good and received.type in (TYPE_IDLE, TYPE_PAYLOAD)


def judging_bad(bench):
    entry = bench.v1.get(bench.cycle)
    return bool(entry) and entry[1] and not (entry[0].crc_ok and not entry[0].uncorrectable)


def idle_v1(bench):
    """A cycle with no result in V1, after some flits were judged."""
    return not bench.v1 and bench.cycle not in bench.results and len(bench.reports) > UPSET_AFTER


async def traffic_run(dut, seed, name, copy, mask, moment, clock=True):
    bench = await started(dut, seed, clock=clock)
    bench.take_rate = 0.5
    seq = 0
    for index in range(FLITS):
        received, flit_type = traffic_flit(bench, index, seq)
        bench.send(received)
        if flit_type == TYPE_PAYLOAD:
            seq += 1
    voted = register(dut, name)
    await tick_with_upset(bench, voted, copy, mask, moment)
    await bench.drain()
    await bench.run(40)
    assert bench.writes == list(range(seq)), "hold writes lost or out of order"
    assert bench.model.E == seq
    reported = [report["rx_lc"] for report in bench.reports if report["rx_lc"] is not None]
    assert len(reported) == FLITS, f"{len(reported)} link controls reported, {FLITS} sent"
    assert len(set(copies(voted))) == 1, "the flipped copy was not scrubbed"


# Report stage


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def report_kind_copy(dut):
    """One copy of the reported kind turns a NAK into an ACK or an ACK into a go-back."""
    await traffic_run(dut, SEED, "u_received_lc", 0, KIND_BIT, reporting)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def report_seq_copy(dut):
    """One copy of the reported number moves it 512 away, which would free half the space."""
    await traffic_run(dut, SEED + 1, "u_received_lc", 1, SEQ_TOP_BIT, reporting)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def report_credit_copies(dut):
    """The top bit of each class's reported counter in one copy, a step of 16 units."""
    for lc_class in range(4):
        mask = credit_top_bit(lc_class)
        first = lc_class == 0
        copy = lc_class % 3
        seed = SEED + 2 + lc_class
        await traffic_run(dut, seed, "u_received_lc", copy, mask, reporting, first)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def report_valid_dropped(dut):
    """One copy of the report's valid falls in the cycle it carries link control."""
    await traffic_run(dut, SEED + 6, "u_received_lc", 2, RECEIVED_VALID_BIT, reporting)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def report_valid_raised(dut):
    """One copy of the report's valid rises between reports, which would repeat one."""
    await traffic_run(dut, SEED + 7, "u_received_lc", 0, RECEIVED_VALID_BIT, between_reports)


# V0 stage


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def v0_kind_copy(dut):
    """One copy of the kind in V0 flips while the flit is judged."""
    await traffic_run(dut, SEED + 8, "u_v0_control", 1, KIND_BIT, judging_good)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def v0_seq_copy(dut):
    """One copy of the link-control number in V0 flips while the flit is judged."""
    await traffic_run(dut, SEED + 9, "u_v0_control", 2, SEQ_TOP_BIT, judging_good)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def v0_credit_copies(dut):
    """The top bit of each class's counter in one copy of V0 while the flit is judged."""
    for lc_class in range(4):
        mask = credit_top_bit(lc_class)
        copy = (lc_class + 1) % 3
        first = lc_class == 0
        seed = SEED + 10 + lc_class
        await traffic_run(dut, seed, "u_v0_control", copy, mask, judging_good, first)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def v0_type_copy(dut):
    """One copy of the flit type in V0 makes a payload flit a control flit, or an idle reserved.

    Either drops the flit's link control, and a payload flit read as control is not written.
    """
    await traffic_run(dut, SEED + 14, "u_v0_control", 0, TYPE_HIGH_BIT, judging_good)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def v0_valid_dropped(dut):
    """One copy of V0's valid falls while a good flit is judged, which would drop its verdict."""
    await traffic_run(dut, SEED + 15, "u_v0_flags", 1, FLAG_VALID_BIT, judging_good)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def v0_valid_raised(dut):
    """One copy of V0's valid rises with no result, which would judge the last flit again."""
    await traffic_run(dut, SEED + 16, "u_v0_flags", 2, FLAG_VALID_BIT, idle_v1)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def v0_judge_dropped(dut):
    """One copy of V0's judge flag falls while a good flit is judged."""
    await traffic_run(dut, SEED + 17, "u_v0_flags", 0, FLAG_JUDGE_BIT, judging_good)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def v0_up_dropped(dut):
    """One copy of V0's link-up flag falls while a bad flit is judged.

    Without the vote the bad flit would not be NAKed, which the offers checked against the
    model show.
    """
    bench = await started(dut, SEED + 18)
    bench.take_rate = 1.0
    for seq in range(BAD_SEQ):
        bench.send(flit(bench, TYPE_PAYLOAD, seq))
    bench.send(flit(bench, TYPE_PAYLOAD, BAD_SEQ, "unc"))
    for seq in range(BAD_SEQ + 1, FLITS):
        bench.send(flit(bench, TYPE_PAYLOAD, seq))
    voted = register(dut, "u_v0_flags")
    await tick_with_upset(bench, voted, 1, FLAG_UP_BIT, judging_bad)
    await bench.run(100)
    naks = [seq for _, (kind, seq) in bench.taken_log if kind == LC_NAK]
    assert naks == [BAD_SEQ], f"NAKs sent {naks}"
    bench.send(flit(bench, TYPE_PAYLOAD, BAD_SEQ))
    await bench.drain()
    assert bench.model.E == FLITS
    assert len(set(copies(voted))) == 1, "the flipped copy was not scrubbed"


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def expected_copy_judging(dut):
    """One copy of E moves 16 on while a good flit is judged against it.

    Without the vote the flit would be judged against the wrong E, and the ACK of the flipped
    E - 1 would be offered from the next cycle, acknowledging 16 flits never received.
    """
    await traffic_run(dut, SEED + 19, "u_expected", 2, E_FLIP, judging_good)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def expected_copy_quiet(dut):
    """One copy of E moves 16 on between flits, while only the offered ACK reads it."""
    await traffic_run(dut, SEED + 20, "u_expected", 0, E_FLIP, between_reports)


CASES = [
    "report_kind_copy",
    "report_seq_copy",
    "report_credit_copies",
    "report_valid_dropped",
    "report_valid_raised",
    "v0_kind_copy",
    "v0_seq_copy",
    "v0_credit_copies",
    "v0_type_copy",
    "v0_valid_dropped",
    "v0_valid_raised",
    "v0_judge_dropped",
    "v0_up_dropped",
    "expected_copy_judging",
    "expected_copy_quiet",
]


# The receive checker and hold buffer without the bound checkers, in the build of the other
# upset tests
@pytest.mark.parametrize("testcase", CASES)
def test_rx_lc_upset(testcase):
    # the cases share one build, so parallel workers take turns on it
    lock_path = build_root() / "rx_state_upset_bare.lock"
    lock_path.parent.mkdir(parents=True, exist_ok=True)
    with open(lock_path, "w", encoding="utf-8") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        run(
            name="rx_state_upset_bare",
            toplevel="um_rx_hold_tb",
            rtl=RTL,
            sources=WRAPPER,
            testcase=testcase,
            seed=SEED,
        )


if __name__ == "__main__":
    pytest.main([__file__])
