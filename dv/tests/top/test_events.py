"""Top-level tests of events that only faults or register writes produce."""

import copy
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.axi import AxiStreamFrame

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import modelpath  # noqa: E402,F401

from channel import apply_flit_pattern  # noqa: E402
from env import (  # noqa: E402
    COUNTER_NAMES,
    REG_COUNTERS,
    REG_CTRL,
    REG_DEGRADE_THRESHOLD,
    REG_DEGRADE_WINDOW,
    REG_LANE_CORRECTED,
    REG_LIMITS,
    REG_OCCUPANCY,
    REG_REPLAY_TIMER,
    REG_ROUND_TRIP,
    REG_TRAIN_TIMEOUT,
    STATE_NAMES,
    Env,
    TestFailure,
)
from model import fec, framing  # noqa: E402
from model.crc import crc64_xz  # noqa: E402
from model.flit import TYPE_IDLE, TYPE_PAYLOAD  # noqa: E402
from model.replay import seq_add  # noqa: E402
from test_top import RELEASE_LIMIT, SEED, FlitCorrupter, corrupt_codeword  # noqa: E402

REG_FATAL_CAUSE = 0x01C
CTRL_RUN = 0xF1
CTRL_DISABLED = 0xF0
CTRL_RESTART = 0xF3

STATE_DISABLED = 0
STATE_LOCK = 1
STATE_EXCHANGE = 2
STATE_CHECK = 3
STATE_UP = 4
STATE_RETRAIN = 5
STATE_FAILED = 6

FATAL_MALFORMED = 1 << 1

DEFAULT_REPLAY_TIMER = 0x02000400
DEFAULT_DEGRADE_THRESHOLD = 0x800
DEFAULT_TRAIN_TIMEOUT = 0x4000

TIMER_AND_LIMIT_REGISTERS = {
    "REPLAY_TIMER": REG_REPLAY_TIMER,
    "ROUND_TRIP": REG_ROUND_TRIP,
    "LIMITS": REG_LIMITS,
    "DEGRADE_WINDOW": REG_DEGRADE_WINDOW,
    "DEGRADE_THRESHOLD": REG_DEGRADE_THRESHOLD,
    "TRAIN_TIMEOUT": REG_TRAIN_TIMEOUT,
}


def limits(escalate=8, lock_miss=4, check_pass=4, pause_timeout=16):
    return escalate | lock_miss << 4 | check_pass << 8 | pause_timeout << 16


def committed_counts(monitor):
    """Messages per class committed on the wire so far, across sessions."""
    return [len(monitor.wire_before[c]) + len(monitor.wire_messages[c]) for c in range(4)]


def delivered_prefix(side, msg_class):
    """How many of the messages `side` sent on a class the far end delivered before the first loss."""
    sent = side.sent[msg_class]
    got = side.peer.delivered[msg_class]
    count = 0
    while count < len(sent) and count < len(got) and sent[count] == got[count]:
        count += 1
    return count


async def start_pair(dut, seed, max_cycles, setup=None, up_limit=30_000, **channel):
    env = Env(dut, mode="pair", seed=seed, **channel)
    if setup is not None:
        setup(env)
    await env.start(max_cycles=max_cycles)
    took = await env.wait_up_both(limit=up_limit)
    dut._log.info(f"link up with a confirmed session {took} cycles after the checks began")
    return env


async def wait_for(env, condition, limit, what, step=1):
    start = env.cycle
    while not condition():
        if env.cycle - start > limit:
            raise TestFailure(f"{what} not seen within {limit} cycles")
        await env.cycles(step)
    return env.cycle - start


async def wait_counter(env, side, name, at_least, limit, what, step=64):
    index = COUNTER_NAMES.index(name)
    start = env.cycle
    while await side.read(REG_COUNTERS + 4 * index) < at_least:
        if env.cycle - start > limit:
            raise TestFailure(f"{what} not seen within {limit} cycles")
        await env.cycles(step)
    return env.cycle - start


async def wait_state(env, side, states, limit, what, step=16):
    start = env.cycle
    while (await side.status())["state"] not in states:
        if env.cycle - start > limit:
            raise TestFailure(f"{what} not seen within {limit} cycles")
        await env.cycles(step)
    return env.cycle - start


def expect_counter(env, label, counters, name, expected):
    if counters[name] != expected:
        env.fail(f"{label} {name} reads {counters[name]}, expected {expected}")


class CommitMarks:
    """For every new payload flit on a direction, the messages per class committed on the wire before it."""

    def __init__(self):
        self.before = {}

    def __call__(self, monitor, info):
        parsed = info["parsed"]
        if parsed.flit_type == TYPE_PAYLOAD and parsed.seq == monitor.next_seq:
            self.before[parsed.seq] = committed_counts(monitor)

    def acknowledged(self, monitor):
        """Messages per class that end in flits the far receiver has acknowledged."""
        acked = monitor.acked_early
        if acked == monitor.next_seq:
            return committed_counts(monitor)
        return self.before.get(acked, [0, 0, 0, 0])


def check_acknowledged_delivered(env, side, floor, what):
    """Messages in flits acknowledged by the far end survive a session end (the ACK promises release)."""
    for msg_class in range(4):
        kept = delivered_prefix(side, msg_class)
        if kept < floor[msg_class]:
            env.fail(
                f"{side.name} class {msg_class}: only {kept} messages delivered before the first loss, but "
                f"{floor[msg_class]} ended in flits the far end acknowledged {what}"
            )


def check_losses_counted(env, side, counters, what):
    lost = sum(side.skipped)
    if lost and not (counters["RETRY_DISCARDED"] or counters["INGRESS_DROPS"]):
        env.fail(f"{side.name} lost {lost} messages {what} but counts no discarded flit or message")


class MessageTracker:
    """Per class of one side: whether a message is partly taken at the input port."""

    def __init__(self, env, side):
        self.partial = [False] * 4
        for msg_class in range(4):
            cocotb.start_soon(self._watch(env, side.sources[msg_class].bus, msg_class))

    async def _watch(self, env, bus, msg_class):
        while True:
            await RisingEdge(env.dut.clk)
            if bus.tvalid.value and bus.tready.value:
                self.partial[msg_class] = not bus.tlast.value


async def session_ends(side):
    return await side.read(REG_COUNTERS + 4 * COUNTER_NAMES.index("SESSION_ENDS"))


async def marks_after_session_end(env, side, tracker, before, limit=20_000):
    """Waits for `side` to count a session end past `before` and returns its marks for
    check_tail_delivered. A message partly taken at the session end is drained and discarded, so it
    counts as sent before the mark. No new message is taken until the next session is confirmed, so
    the mark holds until then."""
    await wait_counter(env, side, "SESSION_ENDS", before + 1, limit, f"a session end at {side.name}", step=8)
    return [len(side.sent[c]) + int(tracker.partial[c]) for c in range(4)]


# 1. Ingress aborts


class AbortRecords:
    """Counts abort records in the new payload flits of a direction."""

    def __init__(self):
        self.count = 0

    def __call__(self, monitor, info):
        parsed = info["parsed"]
        if parsed.flit_type == TYPE_PAYLOAD and parsed.seq == monitor.next_seq:
            records = framing.read_directory(parsed.payload_dwords, parsed.records)
            self.count += sum(1 for record in records if record.code == framing.CODE_ABORT)


async def hold_source(env, source, frame, after_beats, cycles):
    """Stop `source` for `cycles` once about `after_beats` beats of `frame` were taken, so that the
    beats already taken are sent in a flit before the beat that breaks the rule arrives."""
    bus = source.bus
    # the source queues a copy of the frame, so it is recognised by its data
    data = bytes(frame.tdata)
    while source.current_frame is None or bytes(source.current_frame.tdata) != data:
        await RisingEdge(env.dut.clk)
    taken = 0
    while taken < after_beats:
        await RisingEdge(env.dut.clk)
        if bus.tvalid.value and bus.tready.value:
            taken += 1
    source.pause = True
    await env.cycles(cycles)
    source.pause = False


def bad_frames(env):
    """A middle beat with a hole in TKEEP, a message of 544 bytes, and a last beat of three bytes."""
    rng = env.rng
    middle = AxiStreamFrame(env.message(rng, 320))
    middle.tkeep = [1] * 320
    middle.tkeep[7 * 32 + 5] = 0
    too_long = AxiStreamFrame(env.message(rng, 544))
    ragged = AxiStreamFrame(env.message(rng, 67))
    return [(1, middle, 4), (2, too_long, 12), (3, ragged, 1)]


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def events_ingress_abort(dut):
    """A sends a message with a hole in TKEEP on a middle beat, one of 544 bytes and one whose last beat
    ends inside a dword, each between good messages on its class. Each is stalled after its first
    beats so that part of it is sent before it is aborted. B delivers none of them and every other
    message intact, and A counts three aborts and sets its INGRESS cause."""
    env = await start_pair(dut, seed=SEED + 101, max_cycles=60_000)
    aborts = AbortRecords()
    env.mon_ab.policies.append(aborts)
    await env.traffic(env.a, 3, sizes=(64, 512))
    await env.traffic(env.b, 3)
    holds = []
    for msg_class, frame, after_beats in bad_frames(env):
        env.send(env.a, msg_class, env.message(env.rng, 96))
        env.a.sources[msg_class].send_nowait(frame)
        env.send(env.a, msg_class, env.message(env.rng, 128))
        holds.append(cocotb.start_soon(hold_source(env, env.a.sources[msg_class], frame, after_beats, 300)))
    await env.traffic(env.a, 3, sizes=(64, 512))
    await env.drain(limit=30_000)
    for hold in holds:
        if not hold.done():
            env.fail("a bad message was never offered in full")
    a = await env.a.counters()
    b = await env.b.counters()
    dut._log.info(f"A counters {a}")
    expect_counter(env, "A", a, "INGRESS_ABORTS", 3)
    expect_counter(env, "A", a, "INGRESS_DROPS", 0)
    expect_counter(env, "B", b, "INGRESS_ABORTS", 0)
    if "INGRESS" not in await env.a.irq_causes():
        env.fail("A's INGRESS interrupt cause is not set after three aborts")
    if "INGRESS" in await env.b.irq_causes():
        env.fail("B's INGRESS interrupt cause is set, but B aborted nothing")
    if aborts.count != 3:
        env.fail(f"{aborts.count} abort records sent A->B for three aborted messages that were partly sent")
    dut._log.info(f"abort records on the wire {aborts.count}; {env.summary()}")
    env.check()


# 2. Forged reserved record, fatal error and restart


class ReservedRecordForger:
    """Replaces one new A->B payload flit with two or more records by the same flit whose last record
    carries the reserved code, with the CRC and check symbols recomputed. The model decoder, in the
    state the receiver has before this flit, must reject it as malformed."""

    def __init__(self, first_seq):
        self.first_seq = first_seq
        self.done = None
        self.before = None

    def __call__(self, monitor, info):
        parsed = info["parsed"]
        if self.done or parsed.flit_type != TYPE_PAYLOAD or parsed.seq != monitor.next_seq:
            return
        if parsed.seq < self.first_seq or parsed.records < 2:
            return
        index = parsed.records - 1
        forged = bytearray(parsed.raw)
        forged[241 - index] = (forged[241 - index] & 0xC0) | framing.CODE_RESERVED
        forged[242:250] = crc64_xz(bytes(forged[:242])).to_bytes(8, "little")
        forged = fec.rs_encode_flit(bytes(forged[:250]) + bytes(6))
        records = framing.read_directory(
            [int.from_bytes(forged[6 + 4 * d : 10 + 4 * d], "little") for d in range(59)], parsed.records
        )
        decoder = copy.deepcopy(monitor.decoder)
        try:
            decoder.decode(records, parsed.payload_dwords)
        except framing.DecodeError as error:
            if error.cause != framing.MALFORMED:
                return
        else:
            return
        apply_flit_pattern(monitor, info, bytes(a ^ b for a, b in zip(parsed.raw, forged)))
        self.done = parsed.seq
        self.before = committed_counts(monitor)


async def reserved_record(dut, seed, far_busy):
    """One A->B payload flit is replaced in flight by a valid flit whose directory holds a reserved code.
    B enters the failed state with FATAL_CAUSE MALFORMED and its FATAL cause, delivers exactly the
    messages that ended in earlier flits, and after CTRL.RESTART on both sides the link comes back and
    every message sent after the restart arrives intact. With `far_busy` B still has messages to send
    when it fails, otherwise its traffic is delivered before the forged flit."""
    env = await start_pair(dut, seed=seed, max_cycles=100_000)
    env.a.gaps_allowed = env.b.gaps_allowed = 1
    trackers = (MessageTracker(env, env.a), MessageTracker(env, env.b))
    forger = ReservedRecordForger(first_seq=12)
    commits_ba = CommitMarks()
    env.mon_ab.policies.append(forger)
    env.mon_ba.policies.append(commits_ba)
    if far_busy:
        await env.traffic(env.a, 12, sizes=(8, 256))
        await env.traffic(env.b, 12)
    else:
        await env.traffic(env.b, 6)
        await env.drain(limit=20_000)
        await env.traffic(env.a, 12, sizes=(8, 256))
    await wait_for(env, lambda: forger.done is not None, 20_000, "a flit to forge", step=8)
    dut._log.info(f"flit {forger.done} forged with a reserved record, {forger.before} messages before it")
    took = await wait_state(env, env.b, (STATE_FAILED,), 2_000, "B in the failed state")
    dut._log.info(f"B failed {took} cycles after the forged flit was sent")
    fatal = await env.b.read(REG_FATAL_CAUSE)
    if fatal != FATAL_MALFORMED:
        env.fail(f"B FATAL_CAUSE reads {fatal:#x}, expected {FATAL_MALFORMED:#x} (MALFORMED)")
    if await env.a.read(REG_FATAL_CAUSE):
        env.fail("A FATAL_CAUSE is set, but only B received the forged flit")
    if "FATAL" not in await env.b.irq_causes():
        env.fail("B's FATAL interrupt cause is not set")
    floor_ba = commits_ba.acknowledged(env.mon_ba)
    # messages ending before the forged flit are delivered, none ending in it or later
    await env.cycles(1500)
    for msg_class in range(4):
        got = len(env.b.delivered[msg_class])
        if got != forger.before[msg_class]:
            env.fail(
                f"B delivered {got} class {msg_class} messages in the failed state, expected the "
                f"{forger.before[msg_class]} that ended before the forged flit"
            )
    if (await env.b.status())["state"] != STATE_FAILED:
        env.fail("B left the failed state without a restart")

    before = [await session_ends(side) for side in (env.a, env.b)]
    await env.a.write(REG_CTRL, CTRL_RESTART)
    await env.b.write(REG_CTRL, CTRL_RESTART)
    after_restart = [
        await marks_after_session_end(env, side, tracker, count)
        for side, tracker, count in zip((env.a, env.b), trackers, before)
    ]
    took = await env.wait_up_both(limit=40_000)
    dut._log.info(f"up again {took} cycles after the restarts")
    fatal = await env.b.read(REG_FATAL_CAUSE)
    if fatal:
        env.fail(f"B FATAL_CAUSE reads {fatal:#x} after CTRL.RESTART, expected 0")
    await env.traffic(env.a, 4)
    await env.traffic(env.b, 4)
    await env.drain(limit=40_000)
    a = await env.a.counters()
    b = await env.b.counters()
    dut._log.info(f"A counters {a}")
    dut._log.info(f"B counters {b}")
    expect_counter(env, "A", a, "SESSION_ENDS", 1)
    expect_counter(env, "B", b, "SESSION_ENDS", 1)
    env.check_tail_delivered(env.a, after_restart[0], "after the restart")
    env.check_tail_delivered(env.b, after_restart[1], "after the restart")
    for msg_class in range(4):
        kept = delivered_prefix(env.a, msg_class)
        if kept < forger.before[msg_class]:
            env.fail(f"A class {msg_class}: {kept} messages delivered before the gap, expected {forger.before[msg_class]}")
    check_acknowledged_delivered(env, env.b, floor_ba, "before B failed")
    check_losses_counted(env, env.a, a, "at the restart")
    check_losses_counted(env, env.b, b, "at the restart")
    dut._log.info(f"lost A->B {env.a.skipped}, B->A {env.b.skipped}; {env.summary()}")
    env.check()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def events_reserved_record(dut):
    """A forged reserved record while B still has messages to send (see reserved_record)."""
    await reserved_record(dut, SEED + 102, far_busy=True)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def events_reserved_record_far_idle(dut):
    """A forged reserved record after B's own traffic was delivered (see reserved_record)."""
    await reserved_record(dut, SEED + 110, far_busy=False)


# 3. Disable under traffic


async def watch_idle(env, side, since, results):
    """Every cycle from `since` on: the first cycle with every lane idle, and any later cycle with a lane
    not idle or idle data not zero."""
    dut = env.dut
    while True:
        await FallingEdge(dut.clk)
        idle = side.tx_idle.value.to_unsigned()
        data = side.tx_data.value.to_unsigned()
        if results.get("first") is None:
            if idle == 0xF:
                results["first"] = env.cycle - since
            continue
        if results.get("stop"):
            return
        if idle != 0xF or data:
            results.setdefault("breaks", []).append((env.cycle, idle, data))


async def disable(dut, seed, sources_busy):
    """CTRL.ENABLE is cleared on A under traffic both ways: A reads disabled and idles every lane with
    zero data at once, and B leaves up. Setting ENABLE again restarts A's session, B ends its own, the
    link comes back, and only messages that the far end had not acknowledged can be lost. With
    `sources_busy` both sides' sources still hold messages, otherwise every message has been packed
    and the last flits are still waiting for their ACK."""
    env = await start_pair(dut, seed=seed, max_cycles=100_000)
    env.a.gaps_allowed = env.b.gaps_allowed = 1
    trackers = (MessageTracker(env, env.a), MessageTracker(env, env.b))
    commits_ab = CommitMarks()
    commits_ba = CommitMarks()
    env.mon_ab.policies.append(commits_ab)
    env.mon_ba.policies.append(commits_ba)
    if sources_busy:
        await env.traffic(env.a, 40)
        await env.traffic(env.b, 40)
        await env.cycles(700)
    else:
        await env.traffic(env.a, 5)
        await env.traffic(env.b, 5)
        sources = env.a.sources + env.b.sources
        await wait_for(env, lambda: all(source.idle() for source in sources), 10_000, "idle sources", step=1)
        # the last flit closes after the pause time-out and is taken at the next flit boundary
        await env.cycles(48)

    floor_ab = commits_ab.acknowledged(env.mon_ab)
    floor_ba = commits_ba.acknowledged(env.mon_ba)
    await env.a.write(REG_CTRL, CTRL_DISABLED)
    idle = {}
    watcher = cocotb.start_soon(watch_idle(env, env.a, env.cycle, idle))
    await env.cycles(64)
    status = await env.a.status()
    if status["state"] != STATE_DISABLED:
        env.fail(f"A STATUS.STATE reads {STATE_NAMES[status['state']]} after ENABLE was cleared, expected disabled")
    if idle.get("first") is None or idle["first"] > 4:
        env.fail(f"A's lanes all idle {idle.get('first')} cycles after ENABLE was cleared, expected at once")
    dut._log.info(f"A idle on every lane {idle.get('first')} cycles after the CTRL write completed")
    await wait_state(env, env.b, (STATE_LOCK, STATE_EXCHANGE, STATE_RETRAIN), 4_000, "B leaving up")
    await env.cycles(3000)
    status = await env.a.status()
    if status["state"] != STATE_DISABLED:
        env.fail(f"A left the disabled state while ENABLE was clear ({STATE_NAMES[status['state']]})")
    idle["stop"] = True
    await env.cycles(2)
    watcher.kill()
    if idle.get("breaks"):
        cycle, lanes, data = idle["breaks"][0]
        env.fail(f"A disabled but at cycle {cycle} phy_tx_idle {lanes:#x}, data {data:#x} ({len(idle['breaks'])} cycles)")
    if "LINK_DOWN" not in await env.a.irq_causes():
        env.fail("A's LINK_DOWN cause is not set after it left up")

    before = [await session_ends(side) for side in (env.a, env.b)]
    await env.a.write(REG_CTRL, CTRL_RUN)
    after_enable = [
        await marks_after_session_end(env, side, tracker, count)
        for side, tracker, count in zip((env.a, env.b), trackers, before)
    ]
    took = await env.wait_up_both(limit=40_000)
    dut._log.info(f"up again {took} cycles after ENABLE was set")
    await env.traffic(env.a, 4)
    await env.traffic(env.b, 4)
    await env.drain(limit=60_000)
    a = await env.a.counters()
    b = await env.b.counters()
    dut._log.info(f"A counters {a}")
    dut._log.info(f"B counters {b}")
    expect_counter(env, "A", a, "SESSION_ENDS", 1)
    expect_counter(env, "B", b, "SESSION_ENDS", 1)
    if "FAR_RESET" not in await env.b.irq_causes():
        env.fail("B's FAR_RESET cause is not set after A's session ended")
    env.check_tail_delivered(env.a, after_enable[0], "after ENABLE was set")
    env.check_tail_delivered(env.b, after_enable[1], "after ENABLE was set")
    check_acknowledged_delivered(env, env.a, floor_ab, "before the disable")
    check_acknowledged_delivered(env, env.b, floor_ba, "before the disable")
    check_losses_counted(env, env.a, a, "at its restart")
    check_losses_counted(env, env.b, b, "at its session end")
    dut._log.info(f"lost A->B {env.a.skipped}, B->A {env.b.skipped}; {env.summary()}")
    env.check()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def events_disable(dut):
    """CTRL.ENABLE cleared on A while both sources still hold messages (see disable)."""
    await disable(dut, SEED + 103, sources_busy=True)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def events_disable_packed(dut):
    """CTRL.ENABLE cleared on A once every message is packed, before the last ACKs (see disable)."""
    await disable(dut, SEED + 111, sources_busy=False)


# 4. x1


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def events_width_x1(dut):
    """Lanes 0-2 are dead both ways from reset: the link comes up at x1 on lane 3, the unused lanes are
    idle, and traffic passes both ways."""

    def setup(env):
        for lane in (0, 1, 2):
            env.ab.kill(lane)
            env.ba.kill(lane)

    env = await start_pair(dut, seed=SEED + 104, max_cycles=100_000, setup=setup)
    for side in (env.a, env.b):
        status = await side.status()
        lanes = await side.lane_status()
        dut._log.info(f"{side.name} status {status}, lanes {lanes}")
        for field in ("tx_width", "rx_width"):
            if status[field] != 1:
                env.fail(f"{side.name} STATUS {field} is x{status[field]}, expected x1")
        if status["tx_map"] != [3] or status["rx_map"] != [3]:
            env.fail(f"{side.name} maps tx {status['tx_map']} rx {status['rx_map']}, expected lane 3")
        if lanes["rx_good"] != 0x8 or lanes["far_good"] != 0x8:
            env.fail(f"{side.name} RX_GOOD {lanes['rx_good']:#x} FAR_GOOD {lanes['far_good']:#x}, expected 0x8")
        idle = side.tx_idle.value.to_unsigned()
        if idle != 0x7:
            env.fail(f"{side.name} phy_tx_idle {idle:#x} while up at x1 on lane 3, expected 0x7")
    await env.traffic(env.a, 6)
    await env.traffic(env.b, 6)
    await env.drain(limit=60_000)
    for monitor in (env.mon_ab, env.mon_ba):
        if tuple(monitor.deframer.active or ()) != (3,):
            env.fail(f"{monitor.name} flits on lanes {monitor.deframer.active}, expected lane 3 alone")
    dut._log.info(env.summary())
    env.check()


# 5. Degrade by corrected bytes


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def events_degrade(dut):
    """A->B lane 1 carries random bit errors at 3e-4, nearly all corrected. B's degrade window is set to
    4,096 cycles and its threshold to 16 bytes, so lane 1 crosses within a window: B marks it, counts
    one degrade, sets its DEGRADE cause, and the link retrains at x2 with A sending on lanes 2-3. The
    threshold is put back once the lane is marked, because the lanes left unused lose their blocks.
    Traffic both ways stays intact."""
    env = await start_pair(dut, seed=SEED + 105, max_cycles=100_000)
    await env.b.write(REG_DEGRADE_WINDOW, 4096)
    await env.b.write(REG_DEGRADE_THRESHOLD, 16)
    for lane in range(4):
        await env.b.write(REG_LANE_CORRECTED + 4 * lane, 0)
    corrected_before = env.mon_ab.counts["corrected_bytes"]
    env.ab.set_bit_error_rate(3e-4, lanes_hit=(1,))
    await env.traffic(env.a, 12)
    await env.traffic(env.b, 12)
    took = await wait_counter(env, env.b, "DEGRADES", 1, 20_000, "a degrade at B", step=32)
    dut._log.info(f"B marked a lane {took} cycles after the errors began")
    await env.b.write(REG_DEGRADE_THRESHOLD, DEFAULT_DEGRADE_THRESHOLD)
    corrected = [await env.b.read(REG_LANE_CORRECTED + 4 * lane) for lane in range(4)]
    dut._log.info(f"B corrected bytes per lane {corrected}, channel model {env.mon_ab.counts['corrected_bytes'] - corrected_before}")
    if corrected[1] <= 16 or corrected[0] or corrected[2] or corrected[3]:
        env.fail(f"B LANE_CORRECTED {corrected}: expected more than 16 on lane 1 and none elsewhere")
    if corrected[1] > env.mon_ab.counts["corrected_bytes"] - corrected_before:
        env.fail(f"B counts {corrected[1]} corrected bytes on lane 1, more than the channel model corrected")
    took = await env.wait_up_both(limit=40_000)
    dut._log.info(f"up again {took} cycles later")
    a = await env.a.status()
    b = await env.b.status()
    dut._log.info(f"A {a}; B {b}")
    if {a["tx_width"], a["rx_width"], b["tx_width"], b["rx_width"]} != {2}:
        env.fail(f"widths after the degrade: A tx {a['tx_width']} rx {a['rx_width']}, B tx {b['tx_width']} rx {b['rx_width']}")
    if a["tx_map"] != [2, 3] or b["rx_map"] != [2, 3]:
        env.fail(f"A->B on A tx {a['tx_map']} / B rx {b['rx_map']}, expected lanes 2-3")
    if b["tx_map"] != [0, 1] or a["rx_map"] != [0, 1]:
        env.fail(f"B->A on B tx {b['tx_map']} / A rx {a['rx_map']}, expected lanes 0-1")
    lanes_b = await env.b.lane_status()
    lanes_a = await env.a.lane_status()
    if lanes_b["degraded"] != 0x2:
        env.fail(f"B LANE_STATUS.DEGRADED reads {lanes_b['degraded']:#x}, expected 0x2")
    if lanes_a["degraded"]:
        env.fail(f"A LANE_STATUS.DEGRADED reads {lanes_a['degraded']:#x}, expected 0")
    await env.traffic(env.a, 4)
    await env.traffic(env.b, 4)
    await env.drain(limit=60_000)
    a = await env.a.counters()
    b = await env.b.counters()
    dut._log.info(f"A counters {a}")
    dut._log.info(f"B counters {b}")
    expect_counter(env, "B", b, "DEGRADES", 1)
    expect_counter(env, "A", a, "DEGRADES", 0)
    if "DEGRADE" not in await env.b.irq_causes():
        env.fail("B's DEGRADE interrupt cause is not set")
    if "DEGRADE" in await env.a.irq_causes():
        env.fail("A's DEGRADE interrupt cause is set")
    if env.mon_ab.counts["uncorrectable"] > env.mon_ab.counts["corrected_bytes"] // 4:
        env.fail(f"the error rate made mostly uncorrectable flits: {env.summary()}")
    dut._log.info(env.summary())
    env.check()


# 6. Replay escalation


class EveryCopyCorrupter:
    """Corrupts every copy of A->B payload flit `seq` until stopped, and keeps A's oldest flit, as the lane
    monitor follows it, when each copy leaves."""

    def __init__(self, seq):
        self.seq = seq
        self.copies = []
        self.oldest = []
        self.stopped = False

    def __call__(self, monitor, info):
        parsed = info["parsed"]
        if self.stopped or parsed.flit_type != TYPE_PAYLOAD or parsed.seq != self.seq:
            return
        corrupt_codeword(monitor, info)
        self.copies.append(info["cycles"][-1])
        self.oldest.append(monitor.tx_acked)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def events_replay_escalation(dut):
    """A's LIMITS.ESCALATE is 3 and every copy of A->B flit 30 is lost: once its replays reach 3, A counts
    one escalation, sets its ESCALATION cause and retrains. B acknowledges 29 before it NAKs 30, so 30 is
    A's oldest flit at its first replay, every replay of it counts, and the one that brings the count
    to 3 still leaves whole before the retrain. After the retrain the flit goes through and both streams
    are intact."""
    escalate = 3
    env = await start_pair(dut, seed=SEED + 106, max_cycles=100_000)
    await env.a.write(REG_LIMITS, limits(escalate=escalate))
    corrupter = EveryCopyCorrupter(seq=30)
    env.mon_ab.policies.append(corrupter)
    await env.traffic(env.a, 24, sizes=(64, 512))
    await env.traffic(env.b, 8)
    took = await wait_counter(env, env.a, "ESCALATIONS", 1, 20_000, "an escalation at A")
    dut._log.info(f"A escalated {took} cycles after the traffic began, copies of flit 30 lost {len(corrupter.copies)}")
    # no flit runs during the retrain, so the blocks tell when to stop
    await wait_for(env, lambda: env.mon_ab.state == STATE_RETRAIN, 3_000, "A's blocks showing retrain", step=8)
    corrupter.stopped = True
    await env.wait_up_both(limit=40_000)
    await env.drain(limit=60_000)
    a = await env.a.counters()
    b = await env.b.counters()
    dut._log.info(f"A counters {a}")
    dut._log.info(f"B counters {b}")
    expect_counter(env, "A", a, "ESCALATIONS", 1)
    expect_counter(env, "B", b, "ESCALATIONS", 0)
    if a["RETRAINS"] < 1:
        env.fail("A counts no retrain after its escalation")
    if "ESCALATION" not in await env.a.irq_causes():
        env.fail("A's ESCALATION interrupt cause is not set")
    dut._log.info(f"copies of flit 30 before the retrain at {corrupter.copies}, A then {corrupter.oldest}")
    if any(oldest != 30 for oldest in corrupter.oldest[1:]):
        env.fail(f"A's oldest flit was {corrupter.oldest} as the copies of flit 30 left, so not every replay counts")
    if len(corrupter.copies) != escalate + 1:
        env.fail(
            f"flit 30 left A's lanes whole {len(corrupter.copies)} times before the retrain, expected the "
            f"original and {escalate} replays"
        )
    cut = [slot["cycle"] for slot in env.mon_ab.cut_flits if slot["type"] == TYPE_PAYLOAD and slot["seq"] == 30]
    if cut:
        env.fail(f"copies of flit 30 from cycles {cut} were cut short on A's lanes")
    dut._log.info(env.summary())
    env.check()


# 7. Full retry buffer


class ReverseBreaker:
    """Makes every idle and payload flit of a direction uncorrectable while active."""

    def __init__(self):
        self.active = True
        self.hits = 0

    def __call__(self, monitor, info):
        if self.active and info["parsed"].flit_type in (TYPE_IDLE, TYPE_PAYLOAD):
            corrupt_codeword(monitor, info)
            self.hits += 1


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def events_retry_full(dut):
    """Every B->A flit is lost while A sends 512-byte messages on all classes, so no ACK reaches A. A stops
    with 64 flits outstanding: OCCUPANCY reads 64 and never more, and the lanes never carry a 65th.
    Once B->A heals, A recovers without an escalation and both streams are intact."""
    env = await start_pair(dut, seed=SEED + 107, max_cycles=100_000)
    breaker = ReverseBreaker()
    env.mon_ba.policies.append(breaker)
    await env.cycles(200)
    await env.traffic(env.a, 10, sizes=(512,))
    seen = []
    start = env.cycle
    while env.cycle - start < 6_000:
        value = await env.a.read(REG_OCCUPANCY)
        seen.append(value & 0x7F)
        if value & 0x7F == 64 and seen.count(64) == 1:
            full_at = env.cycle
            dut._log.info(f"OCCUPANCY reads 64 {full_at - start} cycles after the traffic began")
        if 64 in seen and env.cycle - full_at > 1500:
            break
    peak = max(seen)
    dut._log.info(f"OCCUPANCY peak {peak} over {len(seen)} reads, hold field of the last read {value >> 8 & 0x3F}")
    if peak != 64:
        env.fail(f"OCCUPANCY peaks at {peak} with no ACK returning, expected 64")
    if env.mon_ab.counts["max_outstanding"] != 64:
        env.fail(f"the lanes show at most {env.mon_ab.counts['max_outstanding']} flits outstanding, expected 64")
    breaker.active = False
    await env.traffic(env.b, 4)
    await env.drain(limit=60_000)
    occupancy = await env.a.read(REG_OCCUPANCY) & 0x7F
    if occupancy:
        env.fail(f"OCCUPANCY reads {occupancy} after every message was delivered")
    a = await env.a.counters()
    dut._log.info(f"A counters {a}")
    expect_counter(env, "A", a, "ESCALATIONS", 0)
    dut._log.info(f"{breaker.hits} B->A flits lost; {env.summary()}")
    env.check()


# Zero in every timer and limit register


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def events_zero_timers(dut):
    """Zero is written to every timer and limit register and to CTRL.LANES on both sides just after
    reset. Each reads back zero. A training time-out of zero counts as one cycle, so neither side can
    get past exchange. With TRAIN_TIMEOUT back at its default, the link comes up at x4 (LANES zero
    means all four) with one check pass and a lock-miss limit of one. With REPLAY_TIMER back at its
    default and ESCALATE still zero (one), the first replay of a lost flit escalates once, and the
    streams stay intact."""
    env = Env(dut, mode="pair", seed=SEED + 108)
    await env.start(max_cycles=120_000)
    for side in (env.a, env.b):
        for address in TIMER_AND_LIMIT_REGISTERS.values():
            await side.write(address, 0)
        await side.write(REG_CTRL, 0x01)
    for side in (env.a, env.b):
        for name, address in TIMER_AND_LIMIT_REGISTERS.items():
            value = await side.read(address)
            if value:
                env.fail(f"{side.name} {name} reads {value:#x} after a write of zero")
        dut._log.info(f"{side.name} CTRL reads {await side.read(REG_CTRL):#x} after a write of 0x1")
    start = env.cycle
    states = set()
    while env.cycle - start < 8 * 1025:
        for side in (env.a, env.b):
            states.add((side.name, (await side.status())["state"]))
        await env.cycles(32)
    dut._log.info(f"states seen with TRAIN_TIMEOUT zero: {sorted(states)}")
    if any(state in (STATE_CHECK, STATE_UP) for _, state in states):
        env.fail(f"a side reached check or up with a training time-out of one cycle: {sorted(states)}")

    for side in (env.a, env.b):
        await side.write(REG_TRAIN_TIMEOUT, DEFAULT_TRAIN_TIMEOUT)
    took = await env.wait_up_both(limit=40_000)
    dut._log.info(f"up {took} cycles after TRAIN_TIMEOUT was restored")
    for side in (env.a, env.b):
        status = await side.status()
        if status["tx_width"] != 4 or status["rx_width"] != 4:
            env.fail(f"{side.name} at tx x{status['tx_width']} rx x{status['rx_width']} with LANES zero, expected x4")

    for side in (env.a, env.b):
        await side.write(REG_REPLAY_TIMER, DEFAULT_REPLAY_TIMER)
    corrupter = FlitCorrupter(seq=20)
    env.mon_ab.policies.append(corrupter)
    await env.traffic(env.a, 10, sizes=(64, 512))
    await env.traffic(env.b, 6)
    await wait_counter(env, env.a, "ESCALATIONS", 1, 20_000, "an escalation at A with ESCALATE zero")
    await env.wait_up_both(limit=40_000)
    await env.drain(limit=60_000)
    a = await env.a.counters()
    b = await env.b.counters()
    dut._log.info(f"A counters {a}")
    dut._log.info(f"B counters {b}")
    expect_counter(env, "A", a, "ESCALATIONS", 1)
    for side, counters in ((env.a, a), (env.b, b)):
        expect_counter(env, side.name, counters, "DEGRADES", 0)
        value = await side.read(REG_LIMITS)
        if value:
            env.fail(f"{side.name} LIMITS reads {value:#x} at the end, expected the zero written")
    dut._log.info(env.summary())
    env.check()


# Two-flit burst across a flit boundary


class BoundaryBurst:
    """Wipes the last lane word of A->B payload flit `seq` and the next lane word on every lane, so a
    burst crosses into the following flit. If that word did not hold the next payload flit (a block or
    an idle flit took the slot), it is tried again on a later flit."""

    def __init__(self, seq):
        self.seq = seq
        self.pending = None
        self.pair = None

    def __call__(self, monitor, info):
        parsed = info["parsed"]
        if self.pair or parsed.flit_type not in (TYPE_PAYLOAD, TYPE_IDLE):
            return
        new = parsed.flit_type == TYPE_PAYLOAD and parsed.seq == monitor.next_seq
        if self.pending is not None:
            first, cycle = self.pending
            if new and parsed.seq == seq_add(first, 1) and info["cycles"][0] == cycle:
                self.pair = (first, parsed.seq)
            else:
                self.pending = None
                self.seq = seq_add(monitor.next_seq, 40)
            return
        if new and parsed.seq == self.seq:
            last = info["cycles"][-1]
            for lane in info["active"]:
                monitor.channel.add_mask(last, lane, (1 << 64) - 1)
                monitor.channel.add_mask(last + 1, lane, (1 << 64) - 1)
            self.pending = (parsed.seq, last + 1)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def events_boundary_burst(dut):
    """A burst wipes the last word of one A->B payload flit and the first word of the next at x4. Both
    flits are lost and replayed selectively, and the first beat of each replay leaves B's hold buffer
    within the specification's 160 cycles of its lost copy's last word at B's PHY inputs."""
    env = await start_pair(dut, seed=SEED + 109, max_cycles=100_000)
    _, probe = env.watch_hold()
    burst = BoundaryBurst(seq=40)
    log = []
    env.mon_ab.policies.append(burst)
    env.mon_ab.policies.append(
        lambda m, info: log.append((info["parsed"].seq, info["cycles"][-1] + 40))
        if info["parsed"].flit_type == TYPE_PAYLOAD
        else None
    )
    await env.traffic(env.a, 30, sizes=(64, 256))
    await env.traffic(env.b, 4)
    await env.drain(limit=60_000)
    if burst.pair is None:
        env.fail("the burst never covered two consecutive payload flits")
    else:
        for seq in burst.pair:
            arrivals = [t for s, t in log if s == seq]
            released = [latency for number, latency in probe.latencies if number == seq]
            if len(arrivals) != 2:
                env.fail(f"flit {seq} sent {len(arrivals)} times, expected the lost copy and one replay")
                continue
            if len(released) != 1:
                env.fail(f"the replay of flit {seq} was seen leaving B's hold buffer {len(released)} times, expected once")
                continue
            dut._log.info(
                f"flit {seq}: replay released {released[0]} cycles after the lost copy's last word at B's PHY "
                f"inputs ({arrivals[1] - arrivals[0]} lane to lane)"
            )
            if released[0] > RELEASE_LIMIT:
                env.fail(f"flit {seq}: replay released {released[0]} cycles after the lost copy, limit {RELEASE_LIMIT}")
    if env.mon_ab.counts["gobacks_delivered"] or env.mon_ba.counts["gobacks"]:
        env.fail("go-back NAK for a two-flit burst")
    dut._log.info(env.summary())
    env.check()


# pytest entry points

def run_events(testcase):
    """Runs one test of this file on the shared pair build, bound checkers included."""
    from test_top import PAIR_SOURCES, run_top

    run_top("top_pair", "um_pair_tb", PAIR_SOURCES, testcase, test_module="test_events")


EVENT_TESTS = [
    "events_ingress_abort",
    "events_reserved_record",
    "events_reserved_record_far_idle",
    "events_disable",
    "events_disable_packed",
    "events_width_x1",
    "events_degrade",
    "events_replay_escalation",
    "events_retry_full",
    "events_zero_timers",
    "events_boundary_burst",
]


@pytest.mark.parametrize("testcase", EVENT_TESTS)
def test_events(testcase):
    run_events(testcase)
