"""Top-level tests of fatal causes and the way back from them."""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import modelpath  # noqa: E402,F401

from env import REG_CTRL, REG_LIMITS, STATE_NAMES, TestFailure  # noqa: E402
from model.replay import seq_diff  # noqa: E402
from test_events import (  # noqa: E402
    REG_FATAL_CAUSE,
    STATE_FAILED,
    CommitMarks,
    EveryCopyCorrupter,
    MessageTracker,
    check_acknowledged_delivered,
    check_losses_counted,
    limits,
    marks_after_session_end,
    session_ends,
    start_pair,
    wait_for,
    wait_state,
)
from test_top import SEED  # noqa: E402

CTRL_RESTART = 0xF3
STATE_UP = 4
FATAL_RECEIVE_STATE = 1 << 5
FATAL_REPLAY_STUCK = 1 << 6
FATAL_TRANSMIT_STATE = 1 << 7

# Receive message buffer of the unpacker, as its unit test lays it out: a RAM word holds rows 2k
# and 2k + 1 of one class, each row is four 64-bit groups, and every pointer is 8 bits per class.
ROW_BITS = 256
GROUP_BITS = 64
ROWS_PER_CLASS = 128
WORD_ADDRESS_BITS = 6
POINTER_BITS = 8
POINTER_MODULO = 1 << POINTER_BITS
DWORDS_PER_ROW = 8


def rows_of(message):
    """Rows a message takes in the receive buffer (specification, Credits)."""
    dwords = len(message) // 4
    return -(-dwords // DWORDS_PER_ROW)


class MessageBuffer:
    """B's receive message buffer, reached through the unpacker's instance in um_link."""

    def __init__(self, dut):
        self.clk = dut.clk
        self.buffer = dut.u_link_b.u_msg_unpacker.u_buffer
        self.data = self.buffer.u_ram.u_data.memory

    def pointer(self, name, msg_class):
        value = getattr(self.buffer, name).value.to_unsigned()
        return (value >> (POINTER_BITS * msg_class)) & (POINTER_MODULO - 1)

    def waiting(self, msg_class):
        return (self.pointer("committed_end", msg_class) - self.pointer("read_pointer", msg_class)) % POINTER_MODULO

    async def flip_group(self, msg_class, row, group, offsets):
        """Flip bits of one 64-bit group of `row` between two edges, and confirm the RAM took them."""
        address = (msg_class << WORD_ADDRESS_BITS) | ((row % ROWS_PER_CLASS) >> 1)
        base = (row & 1) * ROW_BITS + group * GROUP_BITS
        await FallingEdge(self.clk)
        word = self.data[address]
        value = word.value.to_unsigned()
        for offset in offsets:
            value ^= 1 << (base + offset)
        word.value = value
        await ReadOnly()
        return word.value.to_unsigned() == value


async def fatal_cause(side):
    return await side.read(REG_FATAL_CAUSE)


async def restart_fails_again(env, side, round_number, limit=40_000):
    """CTRL.RESTART on a failed `side`: it must leave the failed state and return to it with
    RECEIVE_STATE alone. STATUS and FATAL_CAUSE are read back to back from the write on."""
    dut = env.dut
    before = await session_ends(side)
    await side.write(REG_CTRL, CTRL_RESTART)
    start = env.cycle
    states = []
    causes = []
    while True:
        state = (await side.status())["state"]
        fatal = await fatal_cause(side)
        if not states or states[-1] != state:
            states.append(state)
        if not causes or causes[-1] != fatal:
            causes.append(fatal)
        if state == STATE_FAILED and len(states) > 1:
            break
        if env.cycle - start > limit:
            break
    ended = await session_ends(side) - before
    names = [STATE_NAMES[state] for state in states]
    dut._log.info(
        f"restart {round_number}: states {names}, FATAL_CAUSE {[hex(cause) for cause in causes]} over "
        f"{env.cycle - start} cycles, {ended} session ends"
    )
    if len(states) < 2 or states[-1] != STATE_FAILED:
        env.fail(
            f"restart {round_number}: {side.name} did not leave the failed state and return to it within "
            f"{limit} cycles ({names})"
        )
    elif fatal != FATAL_RECEIVE_STATE:
        env.fail(f"restart {round_number}: {side.name} FATAL_CAUSE reads {fatal:#x}, expected {FATAL_RECEIVE_STATE:#x}")


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def failures_message_buffer_double_upset(dut):
    """B's class 2 output is held not ready while A sends it twelve messages, and two bits of one
    64-bit group are flipped in the receive buffer RAM at the first row of a message that no read has
    fetched yet. Once the output is ready again, B delivers exactly the messages in front of that row
    and fails with RECEIVE_STATE alone. Each of two CTRL.RESTART writes takes B out of the failed
    state, and B fails again with RECEIVE_STATE. After rst_n of B the link comes up, and new traffic on every class both
    ways is delivered intact, with only the class 2 messages from the flipped row on lost."""
    env = await start_pair(dut, seed=SEED + 201, max_cycles=200_000)
    slow = 2
    count = 12
    buffer = MessageBuffer(dut)
    sink = env.b.sinks[slow]
    sink.pause = True
    await env.cycles(4)
    base = buffer.pointer("read_pointer", slow)
    if buffer.waiting(slow):
        env.fail(f"class {slow} has {buffer.waiting(slow)} rows waiting before any traffic")

    # Class 2 stays well inside its 128 rows, so every message is taken and committed
    await env.traffic(env.a, count, sizes=(64, 256), classes=(slow,))
    others = 6
    await env.traffic(env.a, others, classes=(0, 1, 3))
    await env.traffic(env.b, others)
    await wait_for(
        env, lambda: len(env.a.sent[slow]) == count, 20_000, f"A's {count} class {slow} messages taken", step=16
    )
    messages = env.a.sent[slow][:count]
    starts = []
    total = 0
    for message in messages:
        starts.append(total)
        total += rows_of(message)
    await wait_for(
        env,
        lambda: (buffer.pointer("committed_end", slow) - base) % POINTER_MODULO == total,
        20_000,
        f"all {total} rows of class {slow} committed at B",
        step=16,
    )
    await wait_for(
        env,
        lambda: all(len(env.b.delivered[c]) == others for c in (0, 1, 3))
        and all(len(env.a.delivered[c]) == others for c in range(4)),
        20_000,
        "the other classes delivered",
        step=16,
    )
    fetched = (buffer.pointer("read_pointer", slow) - base) % POINTER_MODULO
    # two rows of margin past the read pointer, for a read in flight
    target = next((index for index, start in enumerate(starts) if start >= fetched + 2), None)
    if target is None:
        raise TestFailure(f"no message starts two rows past the {fetched} rows fetched of {total}")
    row = (base + starts[target]) % POINTER_MODULO
    landed = await buffer.flip_group(slow, row, 2, (5, 41))
    if not landed:
        env.fail("the flip did not reach the receive buffer RAM")
    dut._log.info(
        f"class {slow}: {total} rows committed, {fetched} fetched, two bits flipped in group 2 of row {row} "
        f"(message {target} of {count})"
    )

    sink.pause = False
    took = await wait_state(env, env.b, (STATE_FAILED,), 4_000, "B in the failed state")
    dut._log.info(f"B failed {took} cycles after the output was released")
    fatal = await fatal_cause(env.b)
    if fatal != FATAL_RECEIVE_STATE:
        env.fail(f"B FATAL_CAUSE reads {fatal:#x}, expected {FATAL_RECEIVE_STATE:#x} (RECEIVE_STATE)")
    await env.cycles(2_000)
    delivered = len(env.b.delivered[slow])
    if delivered != target:
        env.fail(f"B delivered {delivered} class {slow} messages, expected the {target} in front of the flipped row")
    await ReadOnly()
    if int(getattr(dut, f"b_m_axis{slow}_tvalid").value):
        env.fail(f"B offers a beat on class {slow} after the flipped row")
    for msg_class in (0, 1, 3):
        if len(env.b.delivered[msg_class]) != len(env.a.sent[msg_class]):
            env.fail(
                f"B delivered {len(env.b.delivered[msg_class])} of the {len(env.a.sent[msg_class])} class "
                f"{msg_class} messages that were whole before the flip"
            )

    for round_number in (1, 2):
        await restart_fails_again(env, env.b, round_number)
        if len(env.b.delivered[slow]) != target:
            env.fail(f"B delivered class {slow} messages past the flipped row after restart {round_number}")
    fatal = await fatal_cause(env.a)
    if fatal:
        env.fail(f"A FATAL_CAUSE reads {fatal:#x}, expected 0")

    await env.reset(env.b)
    took = await env.wait_up_both(limit=40_000)
    dut._log.info(f"up again {took} cycles after rst_n of B")
    for side in (env.a, env.b):
        fatal = await fatal_cause(side)
        if fatal:
            env.fail(f"{side.name} FATAL_CAUSE reads {fatal:#x} after rst_n of B, expected 0")
    env.a.gaps_allowed = 1
    marks = ([len(sent) for sent in env.a.sent], [len(sent) for sent in env.b.sent])
    await env.traffic(env.a, 6)
    await env.traffic(env.b, 6)
    await env.drain(limit=60_000)
    env.check_tail_delivered(env.a, marks[0], "after rst_n of B")
    env.check_tail_delivered(env.b, marks[1], "after rst_n of B")
    lost = env.a.skipped
    expected = [0, 0, count - target, 0]
    if lost != expected or any(env.b.skipped):
        env.fail(f"messages lost A->B {lost}, B->A {env.b.skipped}, expected {expected} and none")
    dut._log.info(f"lost A->B {lost}; {env.summary()}")
    env.check()


class Feeder:
    """Keeps every class of one side supplied with messages until stopped."""

    def __init__(self, env, side, sizes=(64, 512), depth=3):
        self.env = env
        self.side = side
        self.sizes = sizes
        self.depth = depth
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        env = self.env
        while self.running:
            for msg_class in range(4):
                while self.side.sources[msg_class].count() < self.depth:
                    size = 4 * env.rng.randint(self.sizes[0] // 4, self.sizes[1] // 4)
                    env.send(self.side, msg_class, env.message(env.rng, size))
            await env.cycles(16)


async def lower_escalation_limit(env):
    await env.a.write(REG_LIMITS, limits(escalate=2))


async def escalate_until_stuck(env, feeder):
    """Every copy of one A->B flit is lost with LIMITS.ESCALATE at 2, until A fails."""
    dut = env.dut
    corrupter = EveryCopyCorrupter(seq=(env.mon_ab.next_seq + 10) % 1024)
    env.mon_ab.policies.append(corrupter)
    await env.traffic(env.a, 16, sizes=(64, 512))
    took = await wait_state(env, env.a, (STATE_FAILED,), 150_000, "A in the failed state", step=32)
    feeder.running = False
    corrupter.stopped = True
    escalations = (await env.a.counters())["ESCALATIONS"]
    dut._log.info(
        f"A failed {took} cycles after its traffic began, {len(corrupter.copies)} copies of flit "
        f"{corrupter.seq} lost, ESCALATIONS {escalations}"
    )
    if escalations < 4:
        env.fail(f"A counts {escalations} escalations before REPLAY_STUCK, expected at least 4")


async def break_window(env, feeder):
    """Two copies of A's N move 100 on in one cycle under traffic, as test_window_upset does."""
    dut = env.dut
    await env.traffic(env.a, 16, sizes=(64, 512))
    await env.cycles(3_000)
    controller = dut.u_link_a.u_replay.u_controller
    await FallingEdge(dut.clk)
    value = (controller.next.value.to_unsigned() + 100) % 1024
    for copy in (0, 2):
        getattr(controller.u_next, f"copy{copy}_q").value = value
    took = await wait_state(env, env.a, (STATE_FAILED,), 2_000, "A in the failed state", step=8)
    feeder.running = False
    errors = (await env.a.counters())["PROTOCOL_ERRORS"]
    dut._log.info(f"two copies of A's N set to {value}, A failed {took} cycles later, PROTOCOL_ERRORS {errors}")
    if errors != 1:
        env.fail(f"A counts {errors} protocol errors for the broken window, expected 1")


async def transmit_fatal_with_waiting_flits(dut, seed, setup, cause, expected, name, window_kept=True):
    """A fails on a transmit-side cause while B sends on every class and A's class 1 output is held
    not ready, so B->A flits wait at A's unpacker when the cause is raised. No corrupted or repeated
    message may be delivered, every message that ended in a flit the far receiver had acknowledged
    must be delivered, the other losses must be counted at the restart, and after CTRL.RESTART on A
    the link must come up and carry new traffic both ways. A window that was kept whole cannot
    discard more than 64 flits at the session end."""
    env = await start_pair(dut, seed=seed, max_cycles=300_000)
    env.a.gaps_allowed = env.b.gaps_allowed = 1
    trackers = (MessageTracker(env, env.a), MessageTracker(env, env.b))
    commits_ab, commits_ba = CommitMarks(), CommitMarks()
    env.mon_ab.policies.append(commits_ab)
    env.mon_ba.policies.append(commits_ba)
    # Setup comes before the held port and the feeder. Moving the limit write after them shifts
    # the cause by a few cycles, and at the REPLAY_STUCK case's seed the loss is then not seen.
    if setup is not None:
        await setup(env)
    held = 1
    env.a.sinks[held].pause = True
    feeder = Feeder(env, env.b)

    await cause(env, feeder)
    fatal = await fatal_cause(env.a)
    if fatal != expected:
        env.fail(f"A FATAL_CAUSE reads {fatal:#x}, expected {expected:#x} ({name})")

    # Link control still on the lanes lands before the marks are taken
    await env.cycles(400)
    acked_b = commits_ba.acknowledged(env.mon_ba)
    acked_a = commits_ab.acknowledged(env.mon_ab)
    outstanding_a = seq_diff(env.mon_ab.next_seq, env.mon_ab.acked_early)
    waiting = [len(env.b.sent[c]) - len(env.a.delivered[c]) for c in range(4)]
    dut._log.info(
        f"B->A messages in flits A acknowledged {acked_b}, sent {[len(s) for s in env.b.sent]}, delivered "
        f"{[len(d) for d in env.a.delivered]} (not delivered {waiting}); A->B flits outstanding on the lanes "
        f"{outstanding_a}"
    )
    env.a.sinks[held].pause = False
    await env.cycles(3_000)

    before = [await session_ends(side) for side in (env.a, env.b)]
    await env.a.write(REG_CTRL, CTRL_RESTART)
    after_restart = [
        await marks_after_session_end(env, side, tracker, count, limit=30_000)
        for side, tracker, count in zip((env.a, env.b), trackers, before)
    ]
    took = await env.wait_up_both(limit=40_000)
    dut._log.info(f"up again {took} cycles after the session ends")
    fatal = await fatal_cause(env.a)
    if fatal:
        env.fail(f"A FATAL_CAUSE reads {fatal:#x} after CTRL.RESTART, expected 0")
    await env.traffic(env.a, 6)
    await env.traffic(env.b, 6)
    await env.drain(limit=80_000)
    if (await env.a.status())["state"] != STATE_UP:
        env.fail("A is not up after the new session's traffic")
    a = await env.a.counters()
    b = await env.b.counters()
    dut._log.info(f"A counters {a}")
    dut._log.info(f"B counters {b}")
    if a["RETRY_DISCARDED"] < outstanding_a or window_kept and a["RETRY_DISCARDED"] > 64:
        env.fail(
            f"A RETRY_DISCARDED reads {a['RETRY_DISCARDED']}, expected the {outstanding_a} flits outstanding on "
            f"the lanes or more" + (", and at most 64" if window_kept else "")
        )
    env.check_tail_delivered(env.a, after_restart[0], "after the restart")
    env.check_tail_delivered(env.b, after_restart[1], "after the restart")
    check_acknowledged_delivered(env, env.a, acked_a, f"before {name}")
    check_acknowledged_delivered(env, env.b, acked_b, f"before {name}")
    check_losses_counted(env, env.a, a, "at the restart")
    check_losses_counted(env, env.b, b, "at the restart")
    dut._log.info(f"lost A->B {env.a.skipped}, B->A {env.b.skipped}; {env.summary()}")
    env.check()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def failures_replay_stuck_waiting_flits(dut):
    """REPLAY_STUCK at A from one A->B flit that is lost on every copy, with B->A flits waiting."""
    await transmit_fatal_with_waiting_flits(
        dut, SEED + 202, lower_escalation_limit, escalate_until_stuck, FATAL_REPLAY_STUCK, "REPLAY_STUCK"
    )


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def failures_transmit_state_waiting_flits(dut):
    """TRANSMIT_STATE at A from two copies of its N upset at once, with B->A flits waiting."""
    await transmit_fatal_with_waiting_flits(
        dut, SEED + 203, None, break_window, FATAL_TRANSMIT_STATE, "TRANSMIT_STATE", window_kept=False
    )


# pytest entry points

FAILURE_TESTS = [
    "failures_message_buffer_double_upset",
    "failures_replay_stuck_waiting_flits",
    "failures_transmit_state_waiting_flits",
]


def run_failure(testcase, extra_env=None):
    from test_top import PAIR_SOURCES, run_top

    if testcase == "failures_transmit_state_waiting_flits":
        # The broken window is the fault itself and trips the replay checker's window_bounded, so
        # this case builds without that one checker. The other checkers stay bound.
        sources = [source for source in PAIR_SOURCES if not source.endswith("um_replay_checker.sv")]
        run_top("top_pair_window", "um_pair_tb", sources, testcase, extra_env, test_module="test_failures")
        return
    run_top("top_pair", "um_pair_tb", PAIR_SOURCES, testcase, extra_env, test_module="test_failures")


@pytest.mark.parametrize("testcase", FAILURE_TESTS)
def test_failures(testcase):
    run_failure(testcase)
