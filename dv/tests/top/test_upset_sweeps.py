"""Top-level sweeps of two receive-side upsets over slot phases, message sizes and stop cycles."""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly
from cocotb.utils import get_sim_time

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import modelpath  # noqa: E402,F401

from env import CLOCK_NS, LONG, REG_CTRL, REG_RECEIVE_DISCARDED, Env  # noqa: E402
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
    wait_state,
)
from test_top import SEED  # noqa: E402
from test_upsets import (  # noqa: E402
    FATAL_RECEIVE_STATE,
    HOLD_SLOTS,
    LC_KIND_BITS,
    SEQ_MASK,
    SETTLED_FLITS,
    PassedFlitMessagesLost,
    RestartWindow,
    SetupError,
    UnreceivedFlitFreed,
    failure_message,
    new_session_traffic,
)

BLOCK_PERIOD = 1025
CTRL_ENABLE = 0x1
CTRL_RESTART_BIT = 0x2
LANES_SHIFT = 4
# Cycles left after the link fails for the last link control to reach the far end and act there,
# about two round trips
SETTLE_AFTER_FAIL = 300
# Message bytes per class kept waiting at A's sources, enough to keep its flits back to back at x4
# while a sweep waits for its cycle. The narrow widths send slower and keep less in proportion.
BACKLOG_BYTES = 1_024
RESET_CYCLES = 8


def now_cycle():
    return round(get_sim_time(unit="ns") / CLOCK_NS)


def ctrl_value(lanes, restart=False):
    return lanes << LANES_SHIFT | CTRL_ENABLE | (CTRL_RESTART_BIT if restart else 0)


async def keep_busy(env, side, sizes, classes, width=4):
    """Tops up the messages waiting at `side`'s sources, so its flits leave back to back."""
    backlog = max(2, BACKLOG_BYTES * width // 4 // sizes[-1])
    waiting = min(side.queued[c] - len(side.sent[c]) for c in classes)
    if waiting < backlog:
        await env.traffic(side, backlog, sizes=sizes, classes=classes)


async def restart_pair(env, trackers, lanes):
    """CTRL.RESTART on both sides with CTRL.LANES kept, as restart_both does for all four lanes.
    Neither hold buffer may release a beat between its session end and its unpacker's restart."""
    windows = [RestartWindow(env, side) for side in (env.a, env.b)]
    before = [await session_ends(side) for side in (env.a, env.b)]
    await env.a.write(REG_CTRL, ctrl_value(lanes, restart=True))
    await env.b.write(REG_CTRL, ctrl_value(lanes, restart=True))
    marks = [
        await marks_after_session_end(env, side, tracker, count)
        for side, tracker, count in zip((env.a, env.b), trackers, before)
    ]
    await env.cycles(64)
    for side, window in zip((env.a, env.b), windows):
        if window.beats is None:
            env.fail(f"{side.name}'s session end was not seen")
        elif window.beats:
            env.fail(
                f"{side.name}'s hold buffer released {window.beats} beats between its session end and its "
                "unpacker's restart"
            )
    return marks


async def choose_lanes(env, lanes, sides=None):
    """Clears CTRL.ENABLE and sets it again with CTRL.LANES, which the interface treats as a restart,
    so the next lock takes only those lanes."""
    if lanes == 0xF:
        return
    sides = sides or (env.a, env.b)
    for side in sides:
        await side.write(REG_CTRL, lanes << LANES_SHIFT)
    for side in sides:
        await side.write(REG_CTRL, ctrl_value(lanes))


async def wait_up(env, width):
    took = await env.wait_up_both(limit=40_000)
    for side in (env.a, env.b):
        status = await side.status()
        if status["tx_width"] != width or status["rx_width"] != width:
            raise SetupError(f"setup: {side.name} is up at x{status['tx_width']}/x{status['rx_width']}, not x{width}")
        fatal = await side.read(REG_FATAL_CAUSE)
        if fatal:
            env.fail(f"{side.name} FATAL_CAUSE reads {fatal:#x} in a new session, expected 0")
    return took


# A held mark set above E at every slot phase


class Grid:
    """Positions within the block period of the cycles in which one side's flit slots show at B.
    Slots are fixed by that side's block counter, which runs from its rst_n, so they keep their
    positions across sessions and move with the side's release from reset. A block period holds
    a whole number of slots and the block, so one gap between slots is a cycle longer."""

    def __init__(self, period, released):
        self.period = period
        self.released = released
        self.positions = set()
        self.off_grid = []

    def moved(self, released):
        shift = released - self.released
        self.positions = {(position + shift) % BLOCK_PERIOD for position in self.positions}
        self.released = released

    def seen(self, cycle):
        position = cycle % BLOCK_PERIOD
        if self.complete and position not in self.positions:
            self.off_grid.append(cycle)
        self.positions.add(position)

    @property
    def complete(self):
        positions = sorted(self.positions)
        if len(positions) != (BLOCK_PERIOD - 1) // self.period:
            return False
        gaps = [later - earlier for earlier, later in zip(positions, positions[1:])]
        gaps.append(positions[0] + BLOCK_PERIOD - positions[-1])
        return sorted(gaps) == [self.period] * (len(gaps) - 1) + [self.period + 1]

    def next_after(self, cycle):
        for ahead in range(1, self.period + 2):
            if (cycle + ahead) % BLOCK_PERIOD in self.positions:
                return cycle + ahead
        raise SetupError(f"setup: no slot within {self.period + 1} cycles after cycle {cycle}")


class HeldMarkSweep:
    """B accepts A's back-to-back flits in order. In a cycle in which B judges flit E, an upset sets
    B's held mark of E + 1, which is still on its way, so E moves over it. The phase is the number
    of cycles from the upset to B's next slot start. B must fail with RECEIVE_STATE, its hold buffer
    must stop at E + 1, and A must free no flit that B has not released.

    The phases follow from two grids, the cycles in which B judges A's flits and the cycles in which
    B's sequencer takes a first beat. A grid offers the phase of most flits and, when A's block
    reaches B's verdict a little before B sends its own, one more in between. CTRL.RESTART keeps
    the grids, and a reset of B alone moves B's slots against A's flits."""

    def __init__(self, env, lanes):
        self.env = env
        self.lanes = lanes
        self.width = bin(lanes).count("1")
        self.period = 32 // self.width
        dut = env.dut
        self.verdict = dut.u_link_b.u_rx_checker.u_verdict
        self.merge = dut.u_link_b.u_sequencer.u_merge
        self.hold = dut.u_link_b.u_hold_buffer
        self.oldest = dut.u_link_a.u_replay.u_controller.oldest
        self.trackers = (MessageTracker(env, env.a), MessageTracker(env, env.b))
        # Env.start releases B in the cycle after A
        self.judged = Grid(self.period, now_cycle() - 1)
        self.slots = Grid(self.period, now_cycle())
        self.results = {}
        self.losses = []
        cocotb.start_soon(self._watch())

    async def _watch(self):
        clk = self.env.dut.clk
        while True:
            await FallingEdge(clk)
            if self.verdict.expected_advances.value:
                self.judged.seen(now_cycle())
            await ReadOnly()
            if self.merge.first_taken.value:
                self.slots.seen(now_cycle())

    def offered(self, shift=0):
        """Flits judged per phase in a block period with B's slots moved by `shift` cycles."""
        slots = {(position + shift) % BLOCK_PERIOD for position in self.slots.positions}
        phases = {}
        for position in self.judged.positions:
            ahead = next(ahead for ahead in range(1, self.period + 2) if (position + ahead) % BLOCK_PERIOD in slots)
            phases[ahead] = phases.get(ahead, 0) + 1
        return phases

    async def find_phase(self, pending):
        """Streams A's traffic until B judges a flit in order at a pending phase, and returns its
        number and phase, or None when the grids offer no pending phase."""
        env = self.env
        verdict = self.verdict
        start = verdict.expected_seq.value.to_unsigned()
        for _ in range(6 * BLOCK_PERIOD):
            await keep_busy(env, env.a, (64, 256), (0, 1, 2, 3), self.width)
            await FallingEdge(env.dut.clk)
            if not verdict.expected_advances.value:
                continue
            expected = verdict.expected_seq.value.to_unsigned()
            if seq_diff(expected, start) < SETTLED_FLITS or seq_diff(env.mon_ab.next_seq, expected) < 2:
                continue
            if not (self.judged.complete and self.slots.complete) or verdict.held.value.to_unsigned():
                continue
            if not set(self.offered()) & pending:
                return None, None
            cycle = now_cycle()
            phase = self.slots.next_after(cycle) - cycle
            if phase in pending:
                return expected, phase
        raise SetupError(
            f"setup: no flit judged at phases {sorted(pending)} at x{self.width} "
            f"(grids complete: {self.judged.complete}, {self.slots.complete})"
        )

    async def upset(self, expected, phase):
        """Sets the held mark of E + 1 between the edges of the judging cycle, then follows B's slot
        starts and the link until A has acted on every ACK that B sent."""
        env = self.env
        dut = env.dut
        verdict = self.verdict
        missing = seq_add(expected, 1)
        verdict.held.value = 1 << (missing % HOLD_SLOTS)
        await ReadOnly()
        if verdict.advance.value.to_unsigned() != 2:
            env.fail(f"phase {phase}: the held mark did not reach the advance of E")

        starts = []
        for cycle in range(1, self.period + 5):
            await FallingEdge(dut.clk)
            await ReadOnly()
            if self.merge.first_taken.value:
                control = self.merge.link_ctrl.value.to_unsigned()
                kind = control & ((1 << LC_KIND_BITS) - 1)
                number = (control >> LC_KIND_BITS) & SEQ_MASK
                starts.append((cycle, kind, number))
        if starts and starts[0][0] != phase:
            raise SetupError(f"setup: phase {phase} predicted, but B's slot starts came {[s[0] for s in starts]} cycles later")

        took = await wait_state(env, env.b, (STATE_FAILED,), 4_000, "B in the failed state")
        fatal = await env.b.read(REG_FATAL_CAUSE)
        if fatal != FATAL_RECEIVE_STATE:
            env.fail(f"phase {phase}: B FATAL_CAUSE reads {fatal:#x}, expected {FATAL_RECEIVE_STATE:#x} (RECEIVE_STATE)")
        await env.cycles(SETTLE_AFTER_FAIL)

        # An ACK promises release, so A frees nothing that B has not released by now
        released = self.hold.release_seq.value.to_unsigned()
        freed = self.oldest.value.to_unsigned()
        acked = [cycle for cycle, kind, number in starts if kind == KIND_ACK and number == missing]
        summary = (
            f"x{self.width} phase {phase}: E {expected}, mark of {missing}, B's slot starts (cycle, kind, "
            f"number) {starts}, B failed within {took} cycles, released up to {seq_add(released, -1)}, "
            f"A's oldest {freed}"
        )
        dut._log.info(summary)
        self.results[phase] = summary
        if released != missing:
            env.fail(f"phase {phase}: B's hold buffer stopped at {released}, expected at flit {missing}")
        gap = seq_diff(freed, released)
        if 0 < gap < 512:
            before = self.marks.before
            lost = [after - ahead for after, ahead in zip(before.get(freed, []), before.get(released, []))]
            self.losses.append(
                f"x{self.width} phase {phase}: A freed flits {released} to {seq_add(freed, -1)}, which B never "
                f"received, after the ACK of {missing} left B {acked[0] if acked else '?'} cycles after the "
                f"upset ({lost} messages per class end in them)"
            )
            dut._log.error(self.losses[-1])

    async def regrid(self, pending):
        """Resets B alone, released when its slots give the most pending phases. A sees a far-end
        reset and ends its session. B sends no messages, so no source of B holds a beat."""
        env = self.env
        await FallingEdge(env.dut.clk)
        now = now_cycle()
        waits = range(RESET_CYCLES + 1, RESET_CYCLES + 1 + 4 * self.period)
        score = {wait: len(set(self.offered(now + wait - self.slots.released)) & pending) for wait in waits}
        wait = max(waits, key=lambda wait: (score[wait], -wait))
        if not score[wait]:
            raise SetupError(f"setup: no release of B gives phases {sorted(pending)} at x{self.width}")
        await env.reset(env.b, cycles=wait - 1)
        if now_cycle() != now + wait:
            raise SetupError(f"setup: B released in cycle {now_cycle()}, expected {now + wait}")
        self.slots.moved(now_cycle())
        await choose_lanes(env, self.lanes, (env.b,))

    async def run(self, phases):
        env = self.env
        pending = set(phases)
        while pending:
            await wait_up(env, self.width)
            self.marks = CommitMarks()
            env.mon_ab.policies[:] = [self.marks]
            expected, phase = await self.find_phase(pending)
            if phase is None:
                await self.regrid(pending)
                continue
            await self.upset(expected, phase)
            pending.discard(phase)
            if not pending:
                break

            # Another phase of these grids is reached through CTRL.RESTART, any other by moving them
            offered = self.offered()
            env.dut._log.info(f"x{self.width}: flits judged per phase in a block period {offered}")
            if set(offered) & pending:
                await restart_pair(env, self.trackers, self.lanes)
                continue
            await self.regrid(pending)
        for grid in (self.judged, self.slots):
            if grid.off_grid:
                raise SetupError(f"setup: flits off the expected grid in cycles {grid.off_grid[:8]}")

        # Every phase has had its upset, so the last grids are left through CTRL.RESTART
        after_restart = await restart_pair(env, self.trackers, self.lanes)
        await new_session_traffic(env, after_restart)
        if (await env.b.status())["state"] != STATE_UP:
            env.fail("B is not up after the new session's traffic")
        for phase in sorted(self.results):
            env.dut._log.info(self.results[phase])
        if self.losses:
            env.fail_listed(UnreceivedFlitFreed, "; ".join(self.losses))
        env.dut._log.info(f"lost A->B {env.a.skipped}, B->A {env.b.skipped}; {env.summary()}")
        env.check()


async def held_mark_sweep(dut, lanes, seed, phases=None):
    env = Env(dut, mode="pair", seed=seed)
    await env.start(max_cycles=400_000)
    sweep = HeldMarkSweep(env, lanes)
    await choose_lanes(env, lanes)
    # Every upset and every reset may cut a run of messages each way
    env.a.gaps_allowed = env.b.gaps_allowed = 8 * sweep.period
    await sweep.run(phases or range(1, sweep.period + 1))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def sweeps_held_mark_x4(dut):
    await held_mark_sweep(dut, 0xF, SEED + 51)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def sweeps_held_mark_x2(dut):
    """Every phase takes a session, so the short run takes phases 1 to 8, 12 and 16, and
    UM_TOP_LENGTH=long takes all 16."""
    phases = range(1, 17) if LONG else [*range(1, 9), 12, 16]
    await held_mark_sweep(dut, 0x3, SEED + 52, phases)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def sweeps_held_mark_x1(dut):
    """The short run takes phases 1 to 5 and every eighth, and UM_TOP_LENGTH=long takes all 32."""
    phases = range(1, 33) if LONG else [*range(1, 6), 8, 16, 24, 32]
    await held_mark_sweep(dut, 0x1, SEED + 53, phases)


# A receive-side stop a few cycles from a release check pass

# The release check passes or fails a flit two cycles after its beat 7 is taken (specification,
# Flits lost to a receive-side stop), and a held mark set in cycle t stops the unpacker from t + 2
VERDICT_DELAY = 2
STOP_DELAY = 2
# Beats and a window that the walker can still hold of a flit that has passed (specification,
# Flits lost to a receive-side stop), in cycles
WALKER_LAG = 5


class ReleaseWatch:
    """B's released flits (beat 0 cycle and number), the cycles in which B's release check takes a
    beat 7, and B's first stopped cycle, all since `clear`."""

    def __init__(self, env):
        dut = env.dut
        self.start = dut.b_release_start
        self.beat = dut.b_release_beat
        self.last_beat = dut.u_link_b.u_msg_unpacker.u_release_check.last_beat
        self.stopped = dut.u_link_b.u_msg_unpacker.stopped
        self.clear()
        cocotb.start_soon(self._watch(env))

    def clear(self):
        self.flits = []
        self.last_beats = []
        self.first_stop = None

    async def _watch(self, env):
        while True:
            await FallingEdge(env.dut.clk)
            cycle = now_cycle()
            if self.start.value:
                self.flits.append((cycle, self.beat.value.to_unsigned() & SEQ_MASK))
            if self.last_beat.value:
                self.last_beats.append(cycle)
            if self.stopped.value and self.first_stop is None:
                self.first_stop = cycle

    def expected_count(self, stop):
        """RECEIVE_DISCARDED by the rule of the specification: every released flit that had not
        passed the release check before the first stopped cycle."""
        verdicts = [beat + VERDICT_DELAY for beat in self.last_beats]
        passed = [index for index, (first, _) in enumerate(self.flits)
                  if first < stop and index < len(verdicts) and verdicts[index] < stop]
        return len(self.flits) - len(passed), (verdicts[passed[-1]] if passed else None)


class StopSweep:
    """A sends B back-to-back messages of one size on one class or on all four. Some cycles after
    B's release check takes a beat 7, an upset sets a held mark of B half a window above E, so the
    receive state check raises RECEIVE_STATE and B's unpacker stops `delay` cycles after the
    verdict of that flit (0 stops it in the verdict's own cycle). RECEIVE_DISCARDED must count
    what the specification says, and every message lost must lie in a counted flit. Each stop
    ends its session, and CTRL.RESTART of both sides starts the next."""

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.verdict = dut.u_link_b.u_rx_checker.u_verdict
        self.hold = dut.u_link_b.u_hold_buffer
        self.oldest = dut.u_link_a.u_replay.u_controller.oldest
        self.trackers = (MessageTracker(env, env.a), MessageTracker(env, env.b))
        self.watch = ReleaseWatch(env)
        self.results = []
        self.losses = []

    async def new_session(self):
        env = self.env
        self.delivered = [len(env.b.delivered[c]) for c in range(4)]
        self.discarded = await env.b.read(REG_RECEIVE_DISCARDED)
        self.marks = CommitMarks()
        env.mon_ab.policies[:] = [self.marks]
        self.watch.clear()

    async def stop(self, size, classes, delay):
        env = self.env
        dut = env.dut
        watch = self.watch
        where = f"classes {','.join(map(str, classes))}" if len(classes) > 1 else f"class {classes[0]}"
        label = f"{size}-byte messages on {where}, stop {delay} after the pass"
        await wait_up(env, 4)
        for _ in range(20_000):
            await keep_busy(env, env.a, (size, size), classes)
            await FallingEdge(dut.clk)
            if watch.last_beat.value and len(watch.flits) >= SETTLED_FLITS:
                break
        else:
            raise SetupError(f"setup: {label}: B's release check took no beat 7 after {SETTLED_FLITS} flits")
        taken = now_cycle()
        for _ in range(delay):
            await FallingEdge(dut.clk)
        expected = self.verdict.expected_seq.value.to_unsigned()
        marked = seq_add(expected, HOLD_SLOTS // 2)
        self.verdict.held.value = self.verdict.held.value.to_unsigned() | 1 << (marked % HOLD_SLOTS)
        stop = taken + delay + STOP_DELAY
        await wait_state(env, env.b, (STATE_FAILED,), 4_000, "B in the failed state")
        if watch.first_stop != stop:
            raise SetupError(f"setup: {label}: B's unpacker stopped in cycle {watch.first_stop}, expected {stop}")
        fatal = await env.b.read(REG_FATAL_CAUSE)
        if fatal != FATAL_RECEIVE_STATE:
            env.fail(f"{label}: B FATAL_CAUSE reads {fatal:#x}, expected {FATAL_RECEIVE_STATE:#x} (RECEIVE_STATE)")
        await env.cycles(SETTLE_AFTER_FAIL)

        # An ACK promises release
        released_end = self.hold.release_seq.value.to_unsigned()
        freed = self.oldest.value.to_unsigned()
        if 0 < seq_diff(freed, released_end) < 512:
            env.fail(f"{label}: A freed flits up to {seq_add(freed, -1)}, but B released only up to {seq_add(released_end, -1)}")

        after_restart = await restart_pair(env, self.trackers, 0xF)
        count = await env.b.read(REG_RECEIVE_DISCARDED) - self.discarded
        flits = [seq for _, seq in watch.flits]
        exact, last_pass = watch.expected_count(stop)
        delivered = [len(env.b.delivered[c]) - before for c, before in enumerate(self.delivered)]
        base = self.marks.before.get(flits[0]) if flits else None
        counted_from = flits[len(flits) - count] if 0 < count <= len(flits) else seq_add(flits[-1], 1)
        end = self.marks.before.get(counted_from)
        owed = [after - ahead for after, ahead in zip(end, base)] if end and base else None
        summary = (
            f"{label}: {len(flits)} flits released ({flits[0]} to {flits[-1]}), last pass in cycle {last_pass}, "
            f"stop in cycle {stop}, RECEIVE_DISCARDED +{count} (by the rule {exact}), messages per class "
            f"delivered {delivered}, ending before flit {counted_from} {owed}"
        )
        dut._log.info(summary)
        self.results.append(summary)

        # A flit that passed just before the stop while the walker still held part of it is counted
        # as well, so the count may exceed that of the unpassed flits by that one flit
        walker_flit = last_pass is not None and last_pass >= stop - WALKER_LAG
        if count != exact and not (count == exact + 1 and walker_flit):
            env.fail(f"{label}: B RECEIVE_DISCARDED grew by {count}, expected {exact}")
        if owed is None:
            env.fail(f"{label}: flit {counted_from} or {flits[0] if flits else '?'} was never sent")
        elif any(got < due for got, due in zip(delivered, owed)):
            lost = [max(due - got, 0) for got, due in zip(delivered, owed)]
            self.losses.append(f"{label}: {lost} messages per class end before flit {counted_from} and were neither delivered nor counted")
            dut._log.error(self.losses[-1])
        await self.new_session()
        return after_restart

    async def run(self, cases):
        env = self.env
        await self.new_session()
        after_restart = None
        for size, classes, delay in cases:
            after_restart = await self.stop(size, classes, delay)
        await new_session_traffic(env, after_restart)
        for line in self.results:
            env.dut._log.info(line)
        if self.losses:
            env.fail_listed(PassedFlitMessagesLost, "; ".join(self.losses))
        env.dut._log.info(f"lost A->B {env.a.skipped}, B->A {env.b.skipped}; {env.summary()}")
        env.check()


def stop_cases():
    """Stops in the cycle after the pass for message sizes on class 0 and on all classes, and at
    other distances from the pass for two sizes on class 0."""
    step = 4 if LONG else 8
    one = [(size, (0,), 1) for size in range(8, 65, step)]
    four = [(size, (0, 1, 2, 3), 1) for size in (range(8, 65, 4) if LONG else (8, 16, 32, 64))]
    delays = [(8, (0,), delay) for delay in (0, 2, 4)] + [(16, (0,), delay) for delay in (0, 2, 3, 4, 5, 6, 7)]
    return one + four + delays


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def sweeps_stop_after_pass(dut):
    env = Env(dut, mode="pair", seed=SEED + 54)
    await env.start(max_cycles=400_000)
    cases = stop_cases()
    env.a.gaps_allowed = env.b.gaps_allowed = 2 * len(cases) + 2
    await StopSweep(env).run(cases)


# pytest entry points


def run_sweep(testcase, listed=None):
    from test_top import PAIR_SOURCES, run_top

    try:
        run_top("top_pair", "um_pair_tb", PAIR_SOURCES, testcase, test_module="test_upset_sweeps", listed=listed)
    except (SystemExit, AssertionError) as error:
        if listed is not None and isinstance(error, listed):
            raise
        # A sweep that missed its set-up shows nothing, so it must not count as an expected failure
        message = str(error) if isinstance(error, AssertionError) else failure_message(testcase)
        if "setup:" in message:
            raise RuntimeError(message) from None
        raise AssertionError(message) from None


SWEEP_NAMES = ["sweeps_held_mark_x4", "sweeps_held_mark_x2", "sweeps_held_mark_x1", "sweeps_stop_after_pass"]

# Each mark accepts its own listed failure alone, which the run raises only after every other check
# has passed
LISTED = {}

SWEEP_TESTS = [
    pytest.param(name, marks=pytest.mark.xfail(raises=LISTED[name][0], strict=True, reason=LISTED[name][1]))
    if name in LISTED
    else name
    for name in SWEEP_NAMES
]


@pytest.mark.parametrize("testcase", SWEEP_TESTS)
def test_upset_sweeps(testcase):
    run_sweep(testcase, LISTED[testcase][0] if testcase in LISTED else None)
