"""Receive-side fatal causes while the link is disabled and with flits held behind a gap."""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import modelpath  # noqa: E402,F401

from env import REG_CTRL, REG_IRQ_STATUS, REG_RECEIVE_DISCARDED, STATE_NAMES, TestFailure  # noqa: E402
from model.replay import seq_add, seq_diff  # noqa: E402
from test_events import (  # noqa: E402
    CTRL_DISABLED,
    CTRL_RUN,
    REG_FATAL_CAUSE,
    STATE_DISABLED,
    STATE_FAILED,
    CommitMarks,
    EveryCopyCorrupter,
    MessageTracker,
    committed_counts,
    marks_after_session_end,
    session_ends,
    start_pair,
    wait_for,
    wait_state,
)
from test_top import SEED, FlitCorrupter  # noqa: E402
from test_upsets import HOLD_SLOTS, new_session_traffic, release_check_flip, restart_both  # noqa: E402

REG_IRQ_ENABLE = 0x018
FATAL_RECEIVE_STATE = 1 << 5
IRQ_FATAL = 1 << 4
IRQ_ALL = (1 << 11) - 1
STATE_UP = 4


class SetupError(TestFailure):
    """The case did not reach the state it was written for."""


class PinWatch:
    """Whether a one-bit port was ever high from now until stopped."""

    def __init__(self, env, port):
        self.port = port
        self.high_at = None
        self.running = True
        cocotb.start_soon(self._watch(env))

    async def _watch(self, env):
        while self.running:
            await ReadOnly()
            if self.port.value and self.high_at is None:
                self.high_at = env.cycle
            await FallingEdge(env.dut.clk)


async def all_acknowledged(env, limit=20_000):
    """Waits until each direction's flits have all been acknowledged at the lanes."""
    monitors = (env.mon_ab, env.mon_ba)
    await wait_for(
        env, lambda: all(m.acked_early == m.next_seq for m in monitors), limit, "every flit acknowledged", step=16
    )


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def fatal_while_disabled(dut):
    """B's class 1 output is held not ready while both sides send on every class, and B is disabled
    once every flit is acknowledged, with class 1 messages waiting whole in B's receive buffer. An
    upset then sets a held mark of B half a window above E, which the receive state check finds.
    B must stay disabled, FATAL_CAUSE must read RECEIVE_STATE, the FATAL cause must stay clear
    with irq low, and RECEIVE_DISCARDED must stay 0, since nothing is released. Once the output is
    ready again, the class 1 messages that were whole before the stop must be delivered. Setting
    ENABLE again restarts the link, which must come up with FATAL_CAUSE clear on both sides and
    carry new traffic both ways with nothing lost."""
    env = await start_pair(dut, seed=SEED + 210, max_cycles=100_000)
    trackers = (MessageTracker(env, env.a), MessageTracker(env, env.b))
    held_class = 1
    sink = env.b.sinks[held_class]
    sink.pause = True
    await env.traffic(env.a, 6, sizes=(64, 256))
    await env.traffic(env.b, 6, sizes=(64, 256))
    others = [c for c in range(4) if c != held_class]
    await wait_for(
        env,
        lambda: all(len(env.b.delivered[c]) == 6 for c in others)
        and all(len(env.a.delivered[c]) == 6 for c in range(4)),
        30_000,
        "every message but B's class 1 delivered",
        step=16,
    )
    await all_acknowledged(env)
    # the last ACKs must pass the receive pipeline before reception stops
    await env.cycles(200)
    if env.b.delivered[held_class]:
        raise SetupError(
            f"setup: B delivered {len(env.b.delivered[held_class])} class {held_class} messages with the output held"
        )

    await env.b.write(REG_CTRL, CTRL_DISABLED)
    await wait_state(env, env.b, (STATE_DISABLED,), 50, "B disabled", step=1)
    await env.cycles(200)
    await env.b.write(REG_IRQ_STATUS, IRQ_ALL)
    await env.b.write(REG_IRQ_ENABLE, IRQ_FATAL)
    irq = PinWatch(env, dut.b_irq)

    # Upset between two edges
    await FallingEdge(dut.clk)
    verdict = dut.u_link_b.u_rx_checker.u_verdict
    expected = verdict.expected_seq.value.to_unsigned()
    marked = seq_add(expected, HOLD_SLOTS // 2)
    verdict.held.value = verdict.held.value.to_unsigned() | 1 << (marked % HOLD_SLOTS)
    dut._log.info(f"B disabled with E at {expected}, held mark of {marked} set")
    took = await wait_for_cause(env, env.b, 400)
    dut._log.info(f"B FATAL_CAUSE reads RECEIVE_STATE {took} cycles after the upset")

    states = set()
    for _ in range(40):
        states.add((await env.b.status())["state"])
        await env.cycles(50)
    if states != {STATE_DISABLED}:
        env.fail(f"B in {sorted(STATE_NAMES[s] for s in states)} after a fatal cause while disabled, expected disabled")
    fatal = await env.b.read(REG_FATAL_CAUSE)
    if fatal != FATAL_RECEIVE_STATE:
        env.fail(f"B FATAL_CAUSE reads {fatal:#x} while disabled, expected {FATAL_RECEIVE_STATE:#x} (RECEIVE_STATE)")
    causes = await env.b.irq_causes()
    if causes:
        env.fail(f"B interrupt causes {sorted(causes)} after a fatal cause while disabled, expected none")
    discarded = await env.b.read(REG_RECEIVE_DISCARDED)
    if discarded:
        env.fail(f"B RECEIVE_DISCARDED reads {discarded} with no flit released after the stop")

    sink.pause = False
    await wait_for(
        env, lambda: len(env.b.delivered[held_class]) == 6, 4_000, f"B's class {held_class} messages delivered", step=16
    )
    irq.running = False
    if irq.high_at is not None:
        env.fail(f"B irq high at cycle {irq.high_at} with only the FATAL cause enabled")

    before = [await session_ends(side) for side in (env.a, env.b)]
    await env.b.write(REG_CTRL, CTRL_RUN)
    after_enable = [
        await marks_after_session_end(env, side, tracker, count)
        for side, tracker, count in zip((env.a, env.b), trackers, before)
    ]
    took = await env.wait_up_both(limit=40_000)
    dut._log.info(f"up again {took} cycles after ENABLE was set")
    for side in (env.a, env.b):
        fatal = await side.read(REG_FATAL_CAUSE)
        if fatal:
            env.fail(f"{side.name} FATAL_CAUSE reads {fatal:#x} after the link came back, expected 0")
    if "FATAL" in await env.b.irq_causes():
        env.fail("B's FATAL cause is set, although B never entered the failed state")
    await env.traffic(env.a, 4)
    await env.traffic(env.b, 4)
    await env.drain(limit=40_000)
    env.check_tail_delivered(env.a, after_enable[0], "after ENABLE was set")
    env.check_tail_delivered(env.b, after_enable[1], "after ENABLE was set")
    for side in (env.a, env.b):
        counters = await side.counters()
        for name in ("RETRY_DISCARDED", "INGRESS_DROPS"):
            if counters[name]:
                env.fail(f"{side.name} {name} reads {counters[name]} with every flit acknowledged before the disable")
        if counters["SESSION_ENDS"] != 1:
            env.fail(f"{side.name} SESSION_ENDS reads {counters['SESSION_ENDS']}, expected 1")
    dut._log.info(env.summary())
    env.check()


async def wait_for_cause(env, side, limit):
    start = env.cycle
    while await side.read(REG_FATAL_CAUSE) != FATAL_RECEIVE_STATE:
        if env.cycle - start > limit:
            raise TestFailure(f"{side.name} FATAL_CAUSE not RECEIVE_STATE within {limit} cycles of the upset")
    return env.cycle - start


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def fatal_release_check_open_gap(dut):
    """A->B flit S is lost once and flit S + 4 on every copy, so S + 1 to S + 3 wait in B's hold
    buffer for the replay of S and the flits after S + 4 wait for a gap that is never filled. As
    S + 1 is released after the replay of S, a bit of the CRC field that B's release check keeps
    flips before the verdict. B must fail with RECEIVE_STATE, set its FATAL cause, deliver every
    message that ends before S + 1 and none after, and count in RECEIVE_DISCARDED the three flits
    S + 1 to S + 3 that it released, not the flits held behind S + 4. After CTRL.RESTART on both
    sides, A must count in RETRY_DISCARDED every flit that B had not acknowledged, the held flits
    among them, the messages lost must be exactly those that end in S + 1 or later, and the new
    session's traffic must arrive intact."""
    env = await start_pair(dut, seed=SEED + 211, max_cycles=100_000)
    env.a.gaps_allowed = env.b.gaps_allowed = 1
    trackers = (MessageTracker(env, env.a), MessageTracker(env, env.b))
    marks = CommitMarks()
    env.mon_ab.policies.append(marks)
    gap_seq = seq_add(env.mon_ab.next_seq, 2)
    held_seq = seq_add(gap_seq, 1)
    open_seq = seq_add(gap_seq, 4)
    gap = FlitCorrupter(seq=gap_seq)
    lost = EveryCopyCorrupter(seq=open_seq)
    env.mon_ab.policies += [gap, lost]
    hold = dut.u_link_b.u_hold_buffer
    await env.traffic(env.a, 8, sizes=(64, 128))
    await env.traffic(env.b, 4)

    what = await release_check_flip(21)(env, hold, held_seq)
    # ACKs that reached B a grace time before the flip, which B has surely taken
    b_acknowledged_at_flip = env.mon_ba.acked
    # slots of the flits after S + 4, short of those of S to S + 3
    valid = hold.slot_valid.value.to_unsigned()
    held = [seq_add(open_seq, k) for k in range(1, HOLD_SLOTS - 4) if valid >> (seq_add(open_seq, k) % HOLD_SLOTS) & 1]
    dut._log.info(
        f"flit {gap_seq} lost once and {open_seq} on every copy, flit {held_seq}: {what}; held behind {open_seq}: {held}"
    )
    if not held:
        raise SetupError(f"setup: no flit held behind {open_seq} at B when {held_seq} was released")

    took = await wait_state(env, env.b, (STATE_FAILED,), 4_000, "B in the failed state")
    dut._log.info(f"B failed {took} cycles after the flip")
    fatal = await env.b.read(REG_FATAL_CAUSE)
    if fatal != FATAL_RECEIVE_STATE:
        env.fail(f"B FATAL_CAUSE reads {fatal:#x}, expected {FATAL_RECEIVE_STATE:#x} (RECEIVE_STATE)")
    if "FATAL" not in await env.b.irq_causes():
        env.fail("B's FATAL cause is not set after B failed")
    await env.cycles(500)
    lost.stopped = True

    accepted_end = env.mon_ab.receiver.E
    if accepted_end != open_seq:
        env.fail(f"the receiver model's E is {accepted_end}, expected the never-filled gap at {open_seq}")
    delivered = [len(env.b.delivered[c]) for c in range(4)]
    if delivered != marks.before.get(held_seq):
        env.fail(
            f"B delivered {delivered} messages per class, expected the {marks.before.get(held_seq)} that end before "
            f"flit {held_seq}"
        )
    discarded = await env.b.read(REG_RECEIVE_DISCARDED)
    released = seq_diff(open_seq, held_seq)
    if discarded != released:
        env.fail(
            f"B RECEIVE_DISCARDED reads {discarded}, expected the {released} flits {held_seq} to {seq_add(open_seq, -1)}"
        )
    sent = env.mon_ab.next_seq
    acknowledged = env.mon_ab.acked_early
    wire = committed_counts(env.mon_ab)
    floor = marks.before.get(held_seq, wire)
    if seq_diff(acknowledged, gap_seq) > seq_diff(open_seq, gap_seq):
        env.fail(f"B acknowledged A's flits before {acknowledged}, expected from {gap_seq} to {open_seq}")
    b_sent = env.mon_ba.next_seq
    b_acknowledged = env.mon_ba.acked_early

    after_restart = await restart_both(env, trackers)
    await new_session_traffic(env, after_restart)
    a = await env.a.counters()
    b = await env.b.counters()
    outstanding = seq_diff(sent, acknowledged)
    dut._log.info(
        f"A sent up to {seq_add(sent, -1)}, acknowledged to {acknowledged}; A RETRY_DISCARDED {a['RETRY_DISCARDED']}, "
        f"B RECEIVE_DISCARDED {discarded}"
    )
    if a["RETRY_DISCARDED"] != outstanding:
        env.fail(
            f"A RETRY_DISCARDED reads {a['RETRY_DISCARDED']}, expected the {outstanding} flits from {acknowledged} "
            f"to {seq_add(sent, -1)}"
        )
    # B takes no ACK once it has failed, so it can also count flits that A accepted
    if not seq_diff(b_sent, b_acknowledged) <= b["RETRY_DISCARDED"] <= seq_diff(b_sent, b_acknowledged_at_flip):
        env.fail(
            f"B RETRY_DISCARDED reads {b['RETRY_DISCARDED']}, expected from the {seq_diff(b_sent, b_acknowledged)} "
            f"flits that A had not acknowledged to the {seq_diff(b_sent, b_acknowledged_at_flip)} whose ACKs had "
            "not reached B before the flip"
        )
    expected_lost = [after - before for after, before in zip(wire, floor)]
    if env.a.skipped != expected_lost:
        env.fail(
            f"A->B lost {env.a.skipped} messages per class, expected the {expected_lost} that end in flit {held_seq} "
            "or later"
        )
    discarded_now = await env.b.read(REG_RECEIVE_DISCARDED)
    if discarded_now != discarded:
        env.fail(f"B RECEIVE_DISCARDED went from {discarded} to {discarded_now} in the new session")
    if (await env.b.status())["state"] != STATE_UP:
        env.fail("B is not up after the new session's traffic")
    dut._log.info(f"lost A->B {env.a.skipped}, B->A {env.b.skipped}; {env.summary()}")
    env.check()


# pytest entry points

FATAL_TESTS = ["fatal_while_disabled", "fatal_release_check_open_gap"]


@pytest.mark.parametrize("testcase", FATAL_TESTS)
def test_fatal_cases(testcase):
    from test_top import PAIR_SOURCES, run_top

    run_top("top_pair", "um_pair_tb", PAIR_SOURCES, testcase, test_module="test_fatal_cases")
