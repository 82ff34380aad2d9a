"""Top-level single upsets in receive-side registers that keep one copy."""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import modelpath  # noqa: E402,F401

from env import REG_CTRL, REG_RECEIVE_DISCARDED, Env, TestFailure  # noqa: E402
from model.flit import KIND_ACK  # noqa: E402
from model.replay import seq_add, seq_diff  # noqa: E402
from test_events import (  # noqa: E402
    REG_FATAL_CAUSE,
    STATE_FAILED,
    STATE_UP,
    CommitMarks,
    MessageTracker,
    marks_after_session_end,
    session_ends,
    start_pair,
    wait_for,
    wait_state,
)
from test_top import SEED  # noqa: E402

CTRL_RESTART = 0xF3
FATAL_RECEIVE_STATE = 1 << 5
HOLD_SLOTS = 32
SEQ_MASK = 0x3FF
LC_KIND_BITS = 2
# Flits B must have accepted in order before the upset, so the ACKs are steady
SETTLED_FLITS = 16
TRACE_CYCLES = 12


class SetupError(TestFailure):
    """The case did not reach the state it was written for."""


class UnreceivedFlitFreed(TestFailure):
    """A freed a flit that B's hold buffer never released, after the ACK of a flit that E moved
    over by a held-mark upset."""


class PassedFlitMessagesLost(TestFailure):
    """Messages that end in flits which passed B's release check before a receive-side stop were
    neither delivered nor counted in RECEIVE_DISCARDED."""


class RestartWindow:
    """Beats that leave one side's hold buffer after its session end and before its unpacker
    restarts. The release check counts flits from the unpacker's restart, so it relies on there
    being none."""

    def __init__(self, env, side):
        link = getattr(env.dut, f"u_link_{side.name.lower()}")
        self.session_end = link.u_link_manager.session_end
        self.unpacker_restart = link.u_msg_unpacker.session_restart
        self.pop = link.u_hold_buffer.out_pop
        self.beats = None
        cocotb.start_soon(self._watch(env))

    async def _watch(self, env):
        while True:
            await FallingEdge(env.dut.clk)
            if self.session_end.value:
                break
        self.beats = 0
        self.cycles = 0
        while True:
            await FallingEdge(env.dut.clk)
            self.cycles += 1
            if self.unpacker_restart.value:
                return
            self.beats += int(self.pop.value)


async def restart_both(env, trackers):
    """CTRL.RESTART on both sides, and their marks once each session has ended. Neither hold
    buffer may release a beat between its session end and its unpacker's restart."""
    windows = [RestartWindow(env, side) for side in (env.a, env.b)]
    before = [await session_ends(side) for side in (env.a, env.b)]
    await env.a.write(REG_CTRL, CTRL_RESTART)
    await env.b.write(REG_CTRL, CTRL_RESTART)
    marks = [
        await marks_after_session_end(env, side, tracker, count)
        for side, tracker, count in zip((env.a, env.b), trackers, before)
    ]
    await env.cycles(64)
    for side, window in zip((env.a, env.b), windows):
        if window.beats is None:
            env.fail(f"{side.name}'s session end was not seen")
            continue
        env.dut._log.info(f"{side.name}'s unpacker restarted {window.cycles} cycles after its session end")
        if window.beats:
            env.fail(
                f"{side.name}'s hold buffer released {window.beats} beats between its session end and its "
                "unpacker's restart"
            )
    return marks


async def new_session_traffic(env, after_restart):
    took = await env.wait_up_both(limit=40_000)
    env.dut._log.info(f"up again {took} cycles after the restarts")
    for side in (env.a, env.b):
        fatal = await side.read(REG_FATAL_CAUSE)
        if fatal:
            env.fail(f"{side.name} FATAL_CAUSE reads {fatal:#x} after CTRL.RESTART, expected 0")
    await env.traffic(env.a, 6)
    await env.traffic(env.b, 4)
    await env.drain(limit=40_000)
    env.check_tail_delivered(env.a, after_restart[0], "after the restart")
    env.check_tail_delivered(env.b, after_restart[1], "after the restart")


# A held mark set above E by an upset


async def held_mark_at_judge(dut, release_b, slot_start):
    """B accepts A's payload flits in order. In the cycle in which B judges flit E, an upset sets
    B's held mark of E + 1, which is still on its way, so E moves over it. B must fail with
    RECEIVE_STATE and no flit may leave with the ACK of E + 1, because A would free that flit and B
    never stores it. B is released `release_b` cycles after A, which puts B's next slot start
    `slot_start` cycles after the upset."""
    env = Env(dut, mode="pair", seed=SEED + 40)
    await env.start(release_a=0, release_b=release_b, max_cycles=100_000)
    await env.wait_up_both(limit=30_000)
    env.a.gaps_allowed = 1
    trackers = (MessageTracker(env, env.a), MessageTracker(env, env.b))
    marks = CommitMarks()
    env.mon_ab.policies.append(marks)
    verdict = dut.u_link_b.u_rx_checker.u_verdict
    merge = dut.u_link_b.u_sequencer.u_merge
    hold = dut.u_link_b.u_hold_buffer
    oldest = dut.u_link_a.u_replay.u_controller.oldest
    await env.traffic(env.a, 30, sizes=(64, 256))
    await env.traffic(env.b, 4)

    # Upset between two edges of the judging cycle, once the in-order stream has settled
    start = verdict.expected_seq.value.to_unsigned()
    for _ in range(20_000):
        await FallingEdge(dut.clk)
        expected = verdict.expected_seq.value.to_unsigned()
        if verdict.expected_advances.value and seq_diff(expected, start) >= SETTLED_FLITS:
            break
    else:
        raise SetupError("setup: B judged no flit in order")
    missing = seq_add(expected, 1)
    held = verdict.held.value.to_unsigned()
    if held:
        raise SetupError(f"setup: B holds flits ({held:#x}) although A's flits arrive in order")
    verdict.held.value = 1 << (missing % HOLD_SLOTS)
    await ReadOnly()
    if verdict.advance.value.to_unsigned() != 2:
        env.fail("the held mark did not reach the advance of E")
    dut._log.info(f"B judges flit {expected} in order, held mark of {missing} set by the upset")

    # B's first beats and the link control they carry, cycle by cycle from the upset
    starts = []
    for cycle in range(1, TRACE_CYCLES + 1):
        await FallingEdge(dut.clk)
        await ReadOnly()
        if merge.first_taken.value:
            control = merge.link_ctrl.value.to_unsigned()
            kind = control & ((1 << LC_KIND_BITS) - 1)
            number = (control >> LC_KIND_BITS) & SEQ_MASK
            starts.append((cycle, kind, number))
    dut._log.info(f"B's first beats after the upset (cycle, link control kind, number): {starts}")
    if not starts or starts[0][0] != slot_start:
        raise SetupError(f"setup: B's first slot start after the upset is not {slot_start} cycles later: {starts}")

    took = await wait_state(env, env.b, (STATE_FAILED,), 4_000, "B in the failed state")
    dut._log.info(f"B failed within {took} cycles")
    fatal = await env.b.read(REG_FATAL_CAUSE)
    if fatal != FATAL_RECEIVE_STATE:
        env.fail(f"B FATAL_CAUSE reads {fatal:#x}, expected {FATAL_RECEIVE_STATE:#x} (RECEIVE_STATE)")
    await env.cycles(500)

    # An ACK promises release, so A frees nothing that B has not released by now
    released = hold.release_seq.value.to_unsigned()
    freed = oldest.value.to_unsigned()
    acked = [(cycle, number) for cycle, kind, number in starts if kind == KIND_ACK and number == missing]
    dut._log.info(f"B released up to {seq_add(released, -1)}, A's oldest unacknowledged flit is {freed}")
    if released != missing:
        env.fail(f"B's hold buffer stopped at {released}, expected at flit {missing}, which B never received")
    gap = seq_diff(freed, released)
    if 0 < gap < 512:
        lost = [after - before for after, before in zip(marks.before.get(freed, []), marks.before.get(released, []))]
        env.fail_listed(
            UnreceivedFlitFreed,
            f"A freed flits {released} to {seq_add(freed, -1)}, which B never received, after the ACK of {missing} "
            f"left B {acked[0][0] if acked else '?'} cycles after the upset; {lost} messages per class end "
            "in them and no counter counts them"
        )

    discarded = await env.b.read(REG_RECEIVE_DISCARDED)
    after_restart = await restart_both(env, trackers)
    await new_session_traffic(env, after_restart)
    a = await env.a.counters()
    dut._log.info(
        f"A RETRY_DISCARDED {a['RETRY_DISCARDED']}, B RECEIVE_DISCARDED {discarded}; lost A->B "
        f"{env.a.skipped}; {env.summary()}"
    )
    env.check()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def upsets_held_mark_slot_after_ack(dut):
    """B's slot starts three cycles after the upset, the first that would carry the ACK of E + 1
    without the kept offer."""
    await held_mark_at_judge(dut, release_b=3, slot_start=3)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def upsets_held_mark_slot_before_ack(dut):
    """B's slot starts one cycle after the upset, with the ACK of E - 1."""
    await held_mark_at_judge(dut, release_b=0, slot_start=1)


# Upsets on the hold buffer's way out

# Fields of an output queue entry from the least significant bit: last, first, beat data
OUT_ENTRY_LAST_BIT = 0
OUT_ENTRY_FIRST_BIT = 1
# Beat 7 (flit bytes 224 to 255) as it waits in the tail register
TAIL_BASE_BYTE = 224
DIRECTORY_TOP_BYTE = 241
CRC_BYTE = 242
# Read tag of the hold buffer, from the least significant bit: number (10), ram, from_write,
# load_tail, from_tail, push, last, first
TAG_FROM_WRITE_BIT = 11
TAG_FIRST_BIT = 16


async def held_flit_upset(dut, seed, upset):
    """A->B flit S is lost on the channel, so S + 1 and the flits after it wait in B's hold buffer.
    `upset` flips a register on the way out of the hold buffer while S + 1 is released, after the
    replay of S. B must fail with RECEIVE_STATE, deliver no message of S + 1 or a later flit and
    count S + 1 up to the last flit it accepted in RECEIVE_DISCARDED, and after CTRL.RESTART on
    both sides every message of the new session must arrive intact. A's traffic is short enough
    that all its flits are on the wire before the replay, so the flits B accepted are the ones the
    monitor saw."""
    from test_corners import check_receive_discarded
    from test_top import FlitCorrupter

    env = await start_pair(dut, seed=seed, max_cycles=100_000)
    env.a.gaps_allowed = env.b.gaps_allowed = 1
    trackers = (MessageTracker(env, env.a), MessageTracker(env, env.b))
    marks = CommitMarks()
    env.mon_ab.policies.append(marks)
    gap_seq = seq_add(env.mon_ab.next_seq, 2)
    held_seq = seq_add(gap_seq, 1)
    gap = FlitCorrupter(seq=gap_seq)
    env.mon_ab.policies.append(gap)
    hold = dut.u_link_b.u_hold_buffer
    slot = held_seq % HOLD_SLOTS
    await env.traffic(env.a, 5, sizes=(64, 128))
    await env.traffic(env.b, 4)
    await wait_for(env, lambda: hold.slot_valid.value.to_unsigned() >> slot & 1, 20_000, f"flit {held_seq} held at B")

    what = await upset(env, hold, held_seq)
    dut._log.info(f"flit {gap_seq} lost, held flit {held_seq}: {what}")
    sent_at_flip = env.mon_ab.next_seq

    took = await wait_state(env, env.b, (STATE_FAILED,), 4_000, "B in the failed state")
    dut._log.info(f"B failed {took} cycles after the upset")
    fatal = await env.b.read(REG_FATAL_CAUSE)
    if fatal != FATAL_RECEIVE_STATE:
        env.fail(f"B FATAL_CAUSE reads {fatal:#x}, expected {FATAL_RECEIVE_STATE:#x} (RECEIVE_STATE)")
    if not gap.hits:
        env.fail(f"flit {gap_seq} was never corrupted")
    await env.cycles(500)

    # Every message that ends before the upset flit is delivered and none from it on
    accepted_end = env.mon_ab.receiver.E
    if env.mon_ab.next_seq != sent_at_flip or accepted_end != sent_at_flip:
        env.fail(
            f"A's flits {sent_at_flip} to {env.mon_ab.next_seq} and the model's E {accepted_end} disagree, "
            "so the flits B accepted are not known"
        )
    if held_seq not in marks.before:
        env.fail(f"flit {held_seq} was never sent")
    else:
        delivered = [len(env.b.delivered[c]) for c in range(4)]
        if delivered != marks.before[held_seq]:
            env.fail(f"B delivered {delivered} messages per class, expected the {marks.before[held_seq]} "
                     f"that end before flit {held_seq}")
    lost_flits = seq_diff(accepted_end, held_seq)
    dut._log.info(f"flits {held_seq} to {seq_add(accepted_end, -1)} accepted by B and lost ({lost_flits})")

    after_restart = await restart_both(env, trackers)
    hold.u_checker.u_reset_seen.seen.value = 1
    await new_session_traffic(env, after_restart)
    if (await env.b.status())["state"] != STATE_UP:
        env.fail("B is not up after the new session's traffic")
    await check_receive_discarded(env, {env.a: 0, env.b: lost_flits})
    dut._log.info(f"lost A->B {env.a.skipped}, B->A {env.b.skipped}; {env.summary()}")
    env.check()


def queue_mark_flip(beat_mark, flipped_bit):
    """Flips `flipped_bit` of the output queue's head entry while it holds the beat of the held
    flit that carries `beat_mark` (first for beat 0, last for beat 7), between two edges."""

    async def upset(env, hold, held_seq):
        dut = env.dut
        seen_first = False
        for _ in range(4_000):
            await FallingEdge(dut.clk)
            if not hold.out_count.value.to_unsigned() or hold.release_seq.value.to_unsigned() not in (
                held_seq,
                seq_add(held_seq, 1),
            ):
                continue
            entry = hold.out_entry[hold.out_read.value.to_unsigned()]
            value = entry.value.to_unsigned()
            # beat 0 of the held flit reaches the head while R still names it
            if value >> OUT_ENTRY_FIRST_BIT & 1 and hold.release_seq.value.to_unsigned() == held_seq:
                seen_first = True
            if not seen_first or not value >> beat_mark & 1:
                continue
            value ^= 1 << flipped_bit
            entry.value = value
            # The hold buffer's checker asserts the framing that this upset breaks, so all its
            # checks are held off until the session restart
            hold.u_checker.u_reset_seen.seen.value = 0
            await ReadOnly()
            if entry.value.to_unsigned() != value:
                env.fail("the flip did not reach the hold buffer's output queue")
            beat = "beat 0" if beat_mark == OUT_ENTRY_FIRST_BIT else "beat 7"
            mark = "first" if flipped_bit == OUT_ENTRY_FIRST_BIT else "last"
            return f"{mark} mark of {beat} flipped to {value >> flipped_bit & 1} at the head of the output queue"
        raise SetupError(f"setup: the marked beat of flit {held_seq} never reached the head of B's output queue")

    return upset


def tail_flip(flit_byte, bit):
    """Flips one bit of the tail register, which holds beat 7 of the held flit, in the cycle in
    which beat 0 lands and takes its directory from the tail."""

    async def upset(env, hold, held_seq):
        dut = env.dut
        for _ in range(4_000):
            await FallingEdge(dut.clk)
            if not hold.read_landing.value:
                continue
            tag = hold.read_tag.value.to_unsigned()
            if tag & 0x3FF != held_seq or not tag >> TAG_FIRST_BIT & 1 or tag >> TAG_FROM_WRITE_BIT & 1:
                continue
            position = 8 * (flit_byte - TAIL_BASE_BYTE) + bit
            value = hold.tail.value.to_unsigned() ^ (1 << position)
            hold.tail.value = value
            await ReadOnly()
            if hold.tail.value.to_unsigned() != value:
                env.fail("the flip did not reach the tail register")
            return f"bit {bit} of flit byte {flit_byte} flipped in the tail register as beat 0 lands"
        raise SetupError(f"setup: beat 0 of flit {held_seq} never landed from the store")

    return upset


def release_check_flip(bit):
    """Flips one bit of the CRC field that the unpacker's release check keeps from beat 7 of the
    held flit, in the cycle between beat 7 and the verdict."""

    async def upset(env, hold, held_seq):
        dut = env.dut
        check = dut.u_link_b.u_msg_unpacker.u_release_check
        started = False
        for _ in range(4_000):
            await FallingEdge(dut.clk)
            if dut.b_release_start.value and dut.b_release_beat.value.to_unsigned() & SEQ_MASK == held_seq:
                started = True
                continue
            if not started or not check.last_beat.value:
                continue
            await FallingEdge(dut.clk)
            value = check.crc_field.value.to_unsigned() ^ (1 << bit)
            check.crc_field.value = value
            await ReadOnly()
            if check.crc_field.value.to_unsigned() != value:
                env.fail("the flip did not reach the release check's CRC field")
            return f"bit {bit} of the release check's kept CRC field flipped before the verdict"
        raise SetupError(f"setup: beat 7 of flit {held_seq} never reached B's release check")

    return upset


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def upsets_queue_first_cleared(dut):
    await held_flit_upset(dut, SEED + 41, queue_mark_flip(OUT_ENTRY_FIRST_BIT, OUT_ENTRY_FIRST_BIT))


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def upsets_queue_last_on_first_beat(dut):
    await held_flit_upset(dut, SEED + 42, queue_mark_flip(OUT_ENTRY_FIRST_BIT, OUT_ENTRY_LAST_BIT))


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def upsets_queue_last_cleared(dut):
    await held_flit_upset(dut, SEED + 43, queue_mark_flip(OUT_ENTRY_LAST_BIT, OUT_ENTRY_LAST_BIT))


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def upsets_queue_first_on_last_beat(dut):
    await held_flit_upset(dut, SEED + 44, queue_mark_flip(OUT_ENTRY_LAST_BIT, OUT_ENTRY_FIRST_BIT))


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def upsets_tail_directory(dut):
    """Record 0 flips in the tail as beat 0 takes it, so the directory that beat 0 carries and
    the bytes of beat 7 agree, and only the release check's CRC can tell."""
    await held_flit_upset(dut, SEED + 45, tail_flip(DIRECTORY_TOP_BYTE, 3))


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def upsets_tail_crc_field(dut):
    await held_flit_upset(dut, SEED + 46, tail_flip(CRC_BYTE + 2, 5))


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def upsets_release_check_crc_field(dut):
    await held_flit_upset(dut, SEED + 50, release_check_flip(21))


# A receive-side stop just after a flit passes its release check


class ReleaseLog:
    """Numbers of the flits that leave one side's hold buffer, in order, from the testbench probe."""

    def __init__(self, env, side):
        self.seqs = []
        self.start = getattr(env.dut, f"{side.prefix}release_start")
        self.beat = getattr(env.dut, f"{side.prefix}release_beat")
        cocotb.start_soon(self._watch(env))

    async def _watch(self, env):
        while True:
            await FallingEdge(env.dut.clk)
            if self.start.value:
                self.seqs.append(self.beat.value.to_unsigned() & SEQ_MASK)


async def stop_after_pass(dut, delay, count, size, classes):
    """A sends B a steady stream of `count` messages of `size` bytes per class. `delay` cycles
    after B's unpacker takes beat 7 of a flit, an upset sets a held mark of B half a window above
    E, so the receive state check raises RECEIVE_STATE a cycle later and the unpacker stops in the
    cycle after that. Every message that ends in a released flit must be delivered or be in a flit
    that RECEIVE_DISCARDED counts."""
    env = await start_pair(dut, seed=SEED + 47, max_cycles=100_000)
    env.a.gaps_allowed = 1
    trackers = (MessageTracker(env, env.a), MessageTracker(env, env.b))
    marks = CommitMarks()
    env.mon_ab.policies.append(marks)
    releases = ReleaseLog(env, env.b)
    verdict = dut.u_link_b.u_rx_checker.u_verdict
    unpacker = dut.u_link_b.u_msg_unpacker
    await env.traffic(env.a, count, sizes=(size, size), classes=classes)
    await wait_for(env, lambda: len(releases.seqs) >= SETTLED_FLITS, 20_000, f"{SETTLED_FLITS} flits released at B")

    for _ in range(2_000):
        await FallingEdge(dut.clk)
        if unpacker.u_release_check.last_beat.value:
            break
    else:
        raise SetupError("setup: B's unpacker took no beat 7")
    passed_at = len(releases.seqs)
    for _ in range(delay):
        await FallingEdge(dut.clk)
    expected = verdict.expected_seq.value.to_unsigned()
    marked = seq_add(expected, HOLD_SLOTS // 2)
    verdict.held.value = verdict.held.value.to_unsigned() | 1 << (marked % HOLD_SLOTS)
    dut._log.info(
        f"held mark of {marked} set {delay} cycles after beat 7 was taken, with {passed_at} flits released, "
        f"the last {releases.seqs[-1]}"
    )
    for _ in range(2):
        await FallingEdge(dut.clk)
    dut._log.info(
        f"first stopped cycle: stopped {int(unpacker.stopped.value)}, "
        f"{unpacker.beat_count.value.to_unsigned()} beats waiting for the walker"
    )

    await wait_state(env, env.b, (STATE_FAILED,), 4_000, "B in the failed state")
    fatal = await env.b.read(REG_FATAL_CAUSE)
    if fatal != FATAL_RECEIVE_STATE:
        env.fail(f"B FATAL_CAUSE reads {fatal:#x}, expected {FATAL_RECEIVE_STATE:#x} (RECEIVE_STATE)")
    await env.cycles(500)

    # The last `discarded` flits released are counted, and every message that ends before them
    # must be delivered
    discarded = await env.b.read(REG_RECEIVE_DISCARDED)
    released = releases.seqs
    if discarded > len(released):
        env.fail(f"B RECEIVE_DISCARDED reads {discarded}, but only {len(released)} flits were released")
    counted_from = released[len(released) - discarded] if discarded else seq_add(released[-1], 1)
    floor = marks.before.get(counted_from)
    delivered = [len(env.b.delivered[c]) for c in range(4)]
    dut._log.info(
        f"B released flits up to {released[-1]} and counts {discarded} in RECEIVE_DISCARDED (from {counted_from}); "
        f"messages delivered {delivered}, ending before {counted_from} {floor}"
    )
    if floor is None:
        env.fail(f"flit {counted_from} was never sent")
    elif any(got < owed for got, owed in zip(delivered, floor)):
        lost = [max(owed - got, 0) for got, owed in zip(delivered, floor)]
        env.fail_listed(
            PassedFlitMessagesLost,
            f"{lost} messages per class end in flits before {counted_from}, which passed B's release check "
            "before the stop, and were neither delivered nor counted"
        )

    after_restart = await restart_both(env, trackers)
    await new_session_traffic(env, after_restart)
    dut._log.info(f"lost A->B {env.a.skipped}; {env.summary()}")
    env.check()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def upsets_stop_after_pass(dut):
    """The verdict comes two cycles after beat 7, so the unpacker stops in the cycle after the
    flit passes. With 8-byte messages on all four classes the walker keeps up with the release
    port."""
    await stop_after_pass(dut, 1, 60, 8, (0, 1, 2, 3))


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def upsets_stop_after_pass_walker_behind(dut):
    """The same stop with 16-byte messages on class 0 alone. The walker takes the next message of
    a class in the same cycle only when that message runs on past the window, so here it runs
    three beats behind the release port, and the last beats of the flit that has just passed are
    still waiting at the stop."""
    await stop_after_pass(dut, 1, 200, 16, (0,))


# The CRC fix-up register


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def upsets_crc_fixup(dut):
    """B accepts A's payload flits in order. In the cycle in which B judges one, a bit of the CRC
    fix-up's computed register flips, so the good flit fails its CRC. B must drop it as a bad flit
    and NAK it, A must replay it, and both streams must arrive whole with no fatal cause."""
    env = await start_pair(dut, seed=SEED + 49, max_cycles=100_000)
    verdict = dut.u_link_b.u_rx_checker.u_verdict
    fixup = dut.u_link_b.u_rx_checker.u_fixup
    before_a = await env.a.counters()
    before_b = await env.b.counters()
    await env.traffic(env.a, 30, sizes=(64, 256))
    await env.traffic(env.b, 4)
    start = verdict.expected_seq.value.to_unsigned()
    for _ in range(20_000):
        await FallingEdge(dut.clk)
        expected = verdict.expected_seq.value.to_unsigned()
        if verdict.expected_advances.value and seq_diff(expected, start) >= SETTLED_FLITS:
            break
    else:
        raise SetupError("setup: B judged no flit in order")
    fixup.computed_fixed.value = fixup.computed_fixed.value.to_unsigned() ^ 1 << 37
    await ReadOnly()
    if verdict.expected_advances.value:
        env.fail("the flipped bit did not fail the flit's CRC")
    dut._log.info(f"bit 37 of the CRC fix-up flipped as B judges flit {expected}")

    await env.drain(limit=40_000)
    a = await env.a.counters()
    b = await env.b.counters()
    for side in (env.a, env.b):
        fatal = await side.read(REG_FATAL_CAUSE)
        if fatal:
            env.fail(f"{side.name} FATAL_CAUSE reads {fatal:#x}, expected 0")
        if (await side.status())["state"] != STATE_UP:
            env.fail(f"{side.name} is not up after the replay")
    crc_errors = b["CRC_ERRORS"] - before_b["CRC_ERRORS"]
    replays = a["REPLAYS_SELECTIVE"] + a["REPLAYS_GOBACK"] - before_a["REPLAYS_SELECTIVE"] - before_a["REPLAYS_GOBACK"]
    dut._log.info(f"B counted {crc_errors} CRC errors and A replayed {replays} flits; {env.summary()}")
    if crc_errors != 1:
        env.fail(f"B counted {crc_errors} CRC errors, expected 1 for the flit judged with the flipped bit")
    if not replays:
        env.fail(f"A did not replay flit {expected}")
    env.check()


# A stale slot at the session restart


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def upsets_stale_slot_at_restart(dut):
    """A sends B fewer than 32 flits, so slot 0 of B's hold buffer still holds flit 0 when both
    sides restart. In the cycle after B's session end an upset sets the valid bit of slot 0, and
    the hold buffer releases that stale flit as the first flit of the new session. Its number
    matches the release check's new count and its CRC is good, so only the receive state check
    can stop it. B must fail with RECEIVE_STATE before the link comes up, deliver nothing of the
    stale flit, and run a clean session after CTRL.RESTART of B."""
    env = await start_pair(dut, seed=SEED + 48, max_cycles=100_000)
    trackers = (MessageTracker(env, env.a), MessageTracker(env, env.b))
    hold = dut.u_link_b.u_hold_buffer
    link_manager = dut.u_link_b.u_link_manager
    unpacker = dut.u_link_b.u_msg_unpacker
    await env.traffic(env.a, 4, sizes=(64, 256))
    await env.traffic(env.b, 4)
    await env.drain(limit=20_000)
    sent = env.mon_ab.next_seq
    if not 0 < sent < HOLD_SLOTS:
        raise SetupError(f"setup: A sent {sent} payload flits, so slot 0 does not hold flit 0")

    before = [await session_ends(side) for side in (env.a, env.b)]
    await env.a.write(REG_CTRL, CTRL_RESTART)
    await env.b.write(REG_CTRL, CTRL_RESTART)
    for _ in range(20_000):
        await FallingEdge(dut.clk)
        if link_manager.session_end.value:
            break
    else:
        raise SetupError("setup: B's session did not end")
    await FallingEdge(dut.clk)
    unpacker_restart = int(unpacker.session_restart.value)
    hold.slot_valid_q.value = hold.slot_valid_q.value.to_unsigned() | 1
    # The checkers of the receive checker and the hold buffer assert the window that the stale
    # release breaks, so they are held off until the next session restart
    checkers = (dut.u_link_b.u_rx_checker.u_checker.u_reset_seen.seen, hold.u_checker.u_reset_seen.seen)
    for seen in checkers:
        seen.value = 0
    first_beats = 0
    for _ in range(64):
        await FallingEdge(dut.clk)
        first_beats += int(dut.b_release_start.value)
    dut._log.info(
        f"valid bit of slot 0 set in the cycle after B's session end (unpacker restart in that cycle: "
        f"{unpacker_restart}), {first_beats} flits released in the next 64 cycles"
    )
    if first_beats != 1:
        raise SetupError(f"setup: {first_beats} flits released after the upset, expected the stale one")
    for side, tracker, count in zip((env.a, env.b), trackers, before):
        await marks_after_session_end(env, side, tracker, count)

    await wait_state(env, env.b, (STATE_FAILED,), 40_000, "B in the failed state")
    fatal = await env.b.read(REG_FATAL_CAUSE)
    if fatal != FATAL_RECEIVE_STATE:
        env.fail(f"B FATAL_CAUSE reads {fatal:#x}, expected {FATAL_RECEIVE_STATE:#x} (RECEIVE_STATE)")
    discarded = await env.b.read(REG_RECEIVE_DISCARDED)
    dut._log.info(f"B RECEIVE_DISCARDED {discarded}")

    # Neither side has had a session since the restart, so B's restart ends none
    after_restart = [[len(sent) for sent in side.sent] for side in (env.a, env.b)]
    await env.b.write(REG_CTRL, CTRL_RESTART)
    await env.cycles(64)
    for seen in checkers:
        seen.value = 1
    await new_session_traffic(env, after_restart)
    dut._log.info(env.summary())
    env.check()


# pytest entry points


def failure_message(testcase):
    import xml.etree.ElementTree as tree

    sys.path.append(str(HERE.parent.parent))
    import cocotb_run

    run_dir = cocotb_run.build_root() / "top_pair" / f"run_{testcase}"
    results = sorted(run_dir.glob("*.result.xml"), key=lambda path: path.stat().st_mtime)
    if not results:
        return "no cocotb results"
    for case in tree.parse(results[-1]).getroot().iter("testcase"):
        for child in case:
            if child.tag in ("failure", "error"):
                return child.get("message") or ""
    return "no failure in the cocotb results"


def run_upset(testcase, listed=None):
    from test_top import PAIR_SOURCES, run_top

    try:
        run_top("top_pair", "um_pair_tb", PAIR_SOURCES, testcase, test_module="test_upsets", listed=listed)
    except (SystemExit, AssertionError) as error:
        if listed is not None and isinstance(error, listed):
            raise
        # A case that missed its set-up shows nothing, so it must not count as an expected failure
        message = str(error) if isinstance(error, AssertionError) else failure_message(testcase)
        if "setup:" in message:
            raise RuntimeError(message) from None
        raise AssertionError(message) from None


# Each mark accepts its own listed failure alone, which the run raises only after every other check
# has passed
LISTED = {
}

UPSET_TESTS = [
    "upsets_held_mark_slot_after_ack",
    "upsets_held_mark_slot_before_ack",
    "upsets_queue_first_cleared",
    "upsets_queue_last_on_first_beat",
    "upsets_queue_last_cleared",
    "upsets_queue_first_on_last_beat",
    "upsets_tail_directory",
    "upsets_tail_crc_field",
    "upsets_release_check_crc_field",
    "upsets_stop_after_pass",
    "upsets_stop_after_pass_walker_behind",
    "upsets_stale_slot_at_restart",
    "upsets_crc_fixup",
]


@pytest.mark.parametrize("testcase", UPSET_TESTS)
def test_upsets(testcase):
    run_upset(testcase, LISTED.get(testcase))
