"""Lane loss and retrain under traffic on every class, with the credit flow checked on the lanes."""

import random
import sys
from pathlib import Path

import cocotb
import pytest

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import modelpath  # noqa: E402,F401

from env import (  # noqa: E402
    REG_CTRL,
    REG_DEGRADE_THRESHOLD,
    REG_DEGRADE_WINDOW,
    REG_LANE_BLOCK_ERRORS,
    REG_LANE_CORRECTED,
    REG_OCCUPANCY,
    STATE_NAMES,
    TestFailure,
)
from model import framing  # noqa: E402
from model.flit import TYPE_IDLE, TYPE_PAYLOAD  # noqa: E402
from test_events import (  # noqa: E402
    CTRL_RESTART,
    DEFAULT_DEGRADE_THRESHOLD,
    STATE_LOCK,
    STATE_UP,
    start_pair,
    wait_counter,
    wait_for,
    wait_state,
)
from test_failures import Feeder  # noqa: E402
from test_top import SEED, FlitCorrupter  # noqa: E402

CTRL_RETRAIN = 0xF5

# Credit rules (specification, Credits and Transmitter framing rules)
ROWS_PER_CLASS = 128
ROW_DWORDS = 8
UNIT_ROWS = 8
COUNTER_MODULO = 32
MAX_STEP_UNITS = 16
START_ROWS = 16
# A class's output FIFO, whose rows leave the receive buffer while the sink is held (specification,
# Check bits in the three buffers)
OUTPUT_FIFO_ROWS = 4

PROBE_BYTES = 64
PROBE_OFFERED = 64
PROBE_SETTLE = 3_000
PROBE_HOLD = 1_500

LANE_MISS_LIMIT = 4  # LIMITS.LOCK_MISS at reset


def rows_of(dwords):
    return -(-dwords // ROW_DWORDS)


def settled_grant(used):
    """Rows granted and not used once the far buffer is empty. Grants come in whole units, so the
    rows of a partly used unit stay ungranted until more rows are freed."""
    return ROWS_PER_CLASS - used % UNIT_ROWS


def messages_on_grant(outstanding, size):
    """Messages of `size` bytes that one class sends from `outstanding` rows of grant while the far
    sink takes nothing. A message starts only with START_ROWS rows left. The far buffer frees the
    rows it reads into the output FIFO and grants whole units of the space that is neither held nor
    granted."""
    rows = rows_of(size // 4)
    available = outstanding
    spare = ROWS_PER_CLASS - outstanding
    count = 0
    freed = 0
    while True:
        while available >= START_ROWS:
            available -= rows
            count += 1
        newly = min(OUTPUT_FIFO_ROWS, count * rows) - freed
        freed += newly
        spare += newly
        units = spare // UNIT_ROWS
        if not units:
            return count
        spare -= units * UNIT_ROWS
        available += units * UNIT_ROWS


class CreditLedger:
    """Credit flow of both directions as the lanes carry it.

    The grants of a receiver are the steps of the cumulative counters in its own transmitted idle and
    payload flits. The rows its far transmitter uses are those of the messages in the far end's new
    payload flits, each message taking its rows from its first dword. A transmitter never uses a row
    that its far receiver had not yet put on the lanes as granted, a receiver never has more than
    ROWS_PER_CLASS rows granted and not yet used, and once the link is quiet every class has its whole
    buffer granted again, less the rows of a partly used unit."""

    def __init__(self, env):
        self.env = env
        self.directions = {env.mon_ab.name: env.mon_ab, env.mon_ba.name: env.mon_ba}
        self.counters = {name: [0] * 4 for name in self.directions}
        self.granted = {name: [0] * 4 for name in self.directions}
        self.used = {name: [0] * 4 for name in self.directions}
        self.closed = {name: [0] * 4 for name in self.directions}
        self.messages = {name: [0] * 4 for name in self.directions}
        self.decoders = {name: framing.FlitDecoder() for name in self.directions}
        self.sessions = {name: monitor.counts["session_resets"] for name, monitor in self.directions.items()}
        self.broken = False
        for monitor in self.directions.values():
            monitor.policies.append(self)

    def fail(self, text):
        if not self.broken:
            self.env.fail(text)
        self.broken = True

    def __call__(self, monitor, info):
        parsed = info["parsed"]
        if parsed.flit_type not in (TYPE_IDLE, TYPE_PAYLOAD) or self.broken:
            return
        if monitor.counts["session_resets"] != self.sessions[monitor.name]:
            self.fail(f"{monitor.name}: a session ended, which the credit ledger does not follow")
            return
        far = monitor.peer.name
        for msg_class, counter in enumerate(parsed.link_control.credits):
            step = (counter - self.counters[monitor.name][msg_class]) % COUNTER_MODULO
            self.counters[monitor.name][msg_class] = counter
            if step > MAX_STEP_UNITS:
                self.fail(f"{monitor.name} cycle {monitor.cycle}: class {msg_class} credit counter steps by {step} units")
                return
            self.granted[far][msg_class] += step * UNIT_ROWS
            outstanding = self.granted[far][msg_class] - self.used[far][msg_class]
            if outstanding > ROWS_PER_CLASS:
                self.fail(
                    f"{monitor.name} cycle {monitor.cycle}: class {msg_class} has {outstanding} rows granted and not "
                    f"used on {far}, more than the {ROWS_PER_CLASS} of the buffer"
                )
                return
        if parsed.flit_type != TYPE_PAYLOAD or parsed.seq != monitor.next_seq:
            return
        records = framing.read_directory(parsed.payload_dwords, parsed.records)
        decoder = self.decoders[monitor.name]
        try:
            committed = decoder.decode(records, parsed.payload_dwords)
        except framing.DecodeError as error:
            self.fail(f"{monitor.name}: flit {parsed.seq} does not decode for the credit ledger ({error})")
            return
        for msg_class, dwords in committed:
            self.closed[monitor.name][msg_class] += rows_of(len(dwords))
            self.messages[monitor.name][msg_class] += 1
        for msg_class in range(4):
            open_message = decoder.messages[msg_class]
            self.used[monitor.name][msg_class] = self.closed[monitor.name][msg_class] + rows_of(len(open_message or ()))
            if self.used[monitor.name][msg_class] > self.granted[monitor.name][msg_class]:
                self.fail(
                    f"{monitor.name} cycle {monitor.cycle}: flit {parsed.seq} takes class {msg_class} to "
                    f"{self.used[monitor.name][msg_class]} rows used of {self.granted[monitor.name][msg_class]} granted"
                )
                return

    def snapshot(self):
        return {name: (list(self.used[name]), list(self.messages[name])) for name in self.directions}

    def outstanding(self, name):
        return [granted - used for granted, used in zip(self.granted[name], self.used[name])]

    def check_quiet(self, label):
        """Every class of both directions has its whole buffer granted and unused, less the rows of a
        partly used unit."""
        for name in self.directions:
            outstanding = self.outstanding(name)
            wanted = [settled_grant(used) for used in self.used[name]]
            self.env.log.info(f"{label}: {name} rows used {self.used[name]}, granted {self.granted[name]}")
            if outstanding != wanted:
                self.env.fail(f"{label}: {name} rows granted and not used {outstanding}, expected {wanted}")


async def wait_quiet(env, ledger, label, settle=1_000):
    await env.drain(limit=60_000)
    await env.cycles(settle)
    ledger.check_quiet(label)


async def full_credit_probe(env, ledger, label):
    """With every sink of both sides held, every class of both sides is offered more 64-byte messages
    than its grant allows. The lanes must carry exactly the messages that the grant of the quiet link
    allows, and nothing more while the sinks stay held. Then every message is delivered."""
    grants = {name: ledger.outstanding(name) for name in ledger.directions}
    expected = {name: [messages_on_grant(rows, PROBE_BYTES) for rows in grants[name]] for name in grants}
    for side in (env.a, env.b):
        for sink in side.sinks:
            sink.pause = True
    before = ledger.snapshot()
    for side in (env.a, env.b):
        for msg_class in range(4):
            for _ in range(PROBE_OFFERED):
                env.send(side, msg_class, env.message(env.rng, PROBE_BYTES))
    await env.cycles(PROBE_SETTLE)
    settled = ledger.snapshot()
    await env.cycles(PROBE_HOLD)
    after = ledger.snapshot()
    rows = rows_of(PROBE_BYTES // 4)
    for name in before:
        sent = [now - then for now, then in zip(settled[name][1], before[name][1])]
        used = [now - then for now, then in zip(settled[name][0], before[name][0])]
        env.log.info(f"{label}: {name} sent {sent} messages ({used} rows) per class on its grant")
        if sent != expected[name] or used != [count * rows for count in expected[name]]:
            env.fail(
                f"{label}: {name} carried {sent} messages of {PROBE_BYTES} bytes ({used} rows) per class with the "
                f"far sinks held, expected {expected[name]} from grants of {grants[name]} rows"
            )
        if after[name] != settled[name]:
            env.fail(f"{label}: {name} went on sending with the far sinks held ({settled[name]} then {after[name]})")
    for side in (env.a, env.b):
        for sink in side.sinks:
            sink.pause = False
    await wait_quiet(env, ledger, f"{label}, after the probe")


async def lane_counts(side, base):
    return [await side.read(base + 4 * lane) for lane in range(4)]


# REPLAY_TIMER.REPLAY at reset
REPLAY_TIMEOUT = 1024


def follow_replay_timers(env):
    """Both lane monitors check timer go-backs against the replay timer, and count the link-ups and
    retrains that can hide a go-back from the lanes."""
    for monitor in (env.mon_ab, env.mon_ba):
        monitor.replay_timeout = REPLAY_TIMEOUT


def hidden_gobacks_allowed(monitor):
    return monitor.counts["quiet_link_ups"] + monitor.counts["timer_before_retrain"]


def check_sent_counts(env, side, mine, far, carried, gobacks, allowed):
    """FLITS_SENT and the far FLITS_RECEIVED against the new flits that `side` carried on its lanes,
    and REPLAYS_GOBACK against the go-backs the lanes show, given the go-backs that the lanes may not
    show."""
    if mine["FLITS_SENT"] != carried:
        env.fail(f"{side.name} FLITS_SENT reads {mine['FLITS_SENT']}, its lanes carried {carried} new flits")
    if far["FLITS_RECEIVED"] != carried:
        env.fail(
            f"{side.name} FLITS_RECEIVED reads {far['FLITS_RECEIVED']}, {side.name} carried {carried} new flits"
        )

    # Two go-backs count in REPLAYS_GOBACK without showing on the lanes. A retrain can flush a
    # numbered flit before it leaves, and the go-back at link-up then starts from the far end's
    # expected number while its flits show as new numbers (a quiet link-up). And a replay-timer
    # go-back that starts a few cycles before a retrain is cleared before its first flit leaves.
    # The lane monitor counts the quiet link-ups and the retrains that came where the timer may
    # have expired unseen, and we allow one hidden go-back for each.
    hidden = mine["REPLAYS_GOBACK"] - gobacks
    if not 0 <= hidden <= allowed:
        env.fail(
            f"{side.name} REPLAYS_GOBACK reads {mine['REPLAYS_GOBACK']}, its lanes showed {gobacks} go-backs and "
            f"allow {allowed} more (quiet link-ups and retrains as the replay timer may have expired)"
        )


async def check_statistics(env, retrains, block_errors, events=()):
    """Registers of both sides against the lanes once the link is quiet. `block_errors` maps the side
    names to LANE_BLOCK_ERRORS0-3, and `events` names the counters and interrupt causes that the
    test's own faults may set."""
    counters = {side.name: await side.counters() for side in (env.a, env.b)}
    for side, monitor in ((env.a, env.mon_ab), (env.b, env.mon_ba)):
        mine = counters[side.name]
        far = counters[side.peer.name]
        env.log.info(f"{side.name} counters {mine}")
        pairs = (
            ("REPLAYS_SELECTIVE", mine, monitor.counts["selective_replays"]),
            ("NAKS_SENT", mine, monitor.counts["naks"]),
            ("GOBACKS_SENT", mine, monitor.counts["gobacks"]),
        )
        for name, values, seen in pairs:
            if values[name] != seen:
                env.fail(f"{side.name} {name} reads {values[name]}, {monitor.name} carried {seen}")
        check_sent_counts(env, side, mine, far, monitor.counts["new_payload"], monitor.counts["goback_replays"],
                          hidden_gobacks_allowed(monitor))
        quiet = ("DUPLICATES", "HOLD_OVERFLOWS", "ESCALATIONS", "PROTOCOL_ERRORS", "INGRESS_DROPS", "INGRESS_ABORTS",
                 "RETRY_DISCARDED", "DEGRADES", "SESSION_ENDS")
        for name in quiet:
            if mine[name] and name not in events:
                env.fail(f"{side.name} {name} reads {mine[name]}, expected 0")
        if mine["RETRAINS"] != retrains:
            env.fail(f"{side.name} RETRAINS reads {mine['RETRAINS']}, expected {retrains}")
        corrected = await lane_counts(side, REG_LANE_CORRECTED)
        if any(corrected):
            env.fail(f"{side.name} LANE_CORRECTED {corrected} with no bit error on the lanes")
        misses = await lane_counts(side, REG_LANE_BLOCK_ERRORS)
        if misses != block_errors[side.name]:
            env.fail(f"{side.name} LANE_BLOCK_ERRORS {misses}, expected {block_errors[side.name]}")
        occupancy = await side.read(REG_OCCUPANCY)
        if occupancy:
            env.fail(f"{side.name} OCCUPANCY reads {occupancy:#x} with the link quiet")
        causes = await side.irq_causes()
        wanted = {"LINK_UP", "LINK_DOWN", "RETRAIN"}
        unexpected = causes - wanted - {"UNCORRECTABLE"} - set(events)
        if not wanted <= causes or unexpected:
            env.fail(f"{side.name} interrupt causes {sorted(causes)}, expected {sorted(wanted)}")


async def check_lanes(env, label, a_to_b, b_to_a, b_mask, a_mask, degraded=0):
    """Maps of both directions from STATUS, and from LANE_STATUS the far mask that each side chose its
    lanes from (`a_mask` is A's frozen receive mask) and the good receive lanes. A receive lane that
    the far end idles stays good until LIMITS.LOCK_MISS blocks are missed, so only the active lanes
    must be good."""
    a = await env.a.status()
    b = await env.b.status()
    a_lanes = await env.a.lane_status()
    b_lanes = await env.b.lane_status()
    env.log.info(f"{label}: A {a} {a_lanes}; B {b} {b_lanes}")
    seen = (a["tx_map"], b["rx_map"], b["tx_map"], a["rx_map"])
    if seen != (a_to_b, a_to_b, b_to_a, b_to_a):
        env.fail(f"{label}: A tx {seen[0]}, B rx {seen[1]}, B tx {seen[2]}, A rx {seen[3]}, expected A->B {a_to_b} and B->A {b_to_a}")
    far = (a_lanes["far_good"], b_lanes["far_good"])
    if far != (b_mask, a_mask):
        env.fail(f"{label}: FAR_GOOD A {far[0]:#x} B {far[1]:#x}, expected {b_mask:#x} and {a_mask:#x}")
    good = (b_lanes["rx_good"], a_lanes["rx_good"])
    wanted = (sum(1 << lane for lane in a_to_b), sum(1 << lane for lane in b_to_a))
    if any(active & ~seen for seen, active in zip(good, wanted)):
        env.fail(f"{label}: RX_GOOD B {good[0]:#x} A {good[1]:#x}, expected the active lanes {wanted[0]:#x} and {wanted[1]:#x} in them")
    if a_lanes["degraded"] or b_lanes["degraded"] != degraded:
        env.fail(f"{label}: DEGRADED A {a_lanes['degraded']:#x} B {b_lanes['degraded']:#x}, expected 0 and {degraded:#x}")


def check_streams(env):
    """Every message queued was delivered once, in order (the scoreboard checks the order)."""
    for side in (env.a, env.b):
        for msg_class in range(4):
            sent = len(side.sent[msg_class])
            got = len(side.peer.delivered[msg_class])
            if got != sent or sent != side.queued[msg_class]:
                env.fail(f"{side.name} class {msg_class}: {side.queued[msg_class]} queued, {sent} taken, {got} delivered")


async def run_until_new_flits(env, flits, limit):
    start = env.cycle
    base = [env.mon_ab.counts["new_payload"], env.mon_ba.counts["new_payload"]]
    while min(env.mon_ab.counts["new_payload"] - base[0], env.mon_ba.counts["new_payload"] - base[1]) < flits:
        if env.cycle - start > limit:
            raise TestFailure(f"fewer than {flits} new payload flits each way within {limit} cycles")
        await env.cycles(200)


async def lose_lane_under_traffic(env, lane):
    """A->B `lane` loses receive valid and signal detect in up, with every class busy both ways. B must
    retrain and the link come back at x2."""
    dut = env.dut
    await run_until_new_flits(env, 200, 20_000)
    env.ab.kill(lane)
    killed = env.cycle
    took = await wait_state(env, env.b, tuple(s for s in range(7) if s != STATE_UP), 200, "B leaving up", step=4)
    dut._log.info(f"A->B lane {lane} lost at cycle {killed}, B left up {took} cycles later")
    took = await env.wait_up_both(limit=40_000)
    dut._log.info(f"up again {took} cycles later")
    await run_until_new_flits(env, 200, 20_000)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def lane_loss_every_class(dut):
    """A->B lane 1 loses receive valid and signal detect while the link is up at x4 and every class of
    both sides is busy. B retrains, A follows on B's blocks, and the link comes back at x2 with A->B
    on lanes 2-3 and B->A on lanes 0-1. Every message is delivered once and in order, and the lanes
    show no credit lost or invented: a full grant of every class before the loss and after it carries
    exactly the messages that the 16-row start rule allows with the far sinks held. The statistics
    agree with the lanes: one retrain each, every new flit sent and accepted once, the replay and NAK
    counts, and LIMITS.LOCK_MISS block errors on each receive lane that the far end idles at x2."""
    env = await start_pair(dut, seed=SEED + 900, max_cycles=300_000)
    ledger = CreditLedger(env)
    follow_replay_timers(env)
    await wait_quiet(env, ledger, "at link-up", settle=200)
    await full_credit_probe(env, ledger, "x4 before the loss")

    feeders = [Feeder(env, env.a), Feeder(env, env.b)]
    await lose_lane_under_traffic(env, 1)
    for feeder in feeders:
        feeder.running = False
    await wait_quiet(env, ledger, "after the retrain")
    await check_lanes(env, "after the loss", [2, 3], [0, 1], 0b1101, 0b1111)
    await full_credit_probe(env, ledger, "x2 after the loss")

    check_streams(env)
    await check_statistics(
        env,
        retrains=1,
        block_errors={"A": [0, 0, LANE_MISS_LIMIT, LANE_MISS_LIMIT], "B": [LANE_MISS_LIMIT, 0, 0, 0]},
    )
    dut._log.info(env.summary())
    env.check()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def lane_loss_return_widen(dut):
    """As lane_loss_every_class up to x2, then A->B lane 1 comes back while the link runs at x2, and
    CTRL.RETRAIN on A, with every class busy, brings the link back to x4 on all four lanes. Nothing
    is lost or repeated across either retrain, every class has its full grant again, and each side
    counts two retrains."""
    env = await start_pair(dut, seed=SEED + 901, max_cycles=300_000)
    ledger = CreditLedger(env)
    follow_replay_timers(env)
    feeders = [Feeder(env, env.a), Feeder(env, env.b)]
    await lose_lane_under_traffic(env, 1)
    state = await env.a.status()
    if (state["tx_width"], state["rx_width"]) != (2, 2):
        raise TestFailure(f"A at tx x{state['tx_width']} rx x{state['rx_width']} after the loss, expected x2")

    env.ab.revive(1)
    await env.cycles(3_000)
    state = await env.a.status()
    if state["state"] != STATE_UP or state["tx_width"] != 2:
        env.fail(f"A in {STATE_NAMES[state['state']]} at x{state['tx_width']} after lane 1 came back, expected up at x2")
    await env.a.write(REG_CTRL, CTRL_RETRAIN)
    await wait_state(env, env.a, tuple(s for s in range(7) if s != STATE_UP), 200, "A leaving up", step=4)
    took = await env.wait_up_both(limit=40_000)
    dut._log.info(f"up again {took} cycles after CTRL.RETRAIN")
    await run_until_new_flits(env, 200, 20_000)
    for feeder in feeders:
        feeder.running = False
    await wait_quiet(env, ledger, "after the second retrain")
    await check_lanes(env, "after CTRL.RETRAIN", [0, 1, 2, 3], [0, 1, 2, 3], 0b1111, 0b1111)
    await full_credit_probe(env, ledger, "x4 after CTRL.RETRAIN")

    check_streams(env)
    await check_statistics(
        env,
        retrains=2,
        block_errors={"A": [0, 0, LANE_MISS_LIMIT, LANE_MISS_LIMIT], "B": [LANE_MISS_LIMIT, 0, 0, 0]},
    )
    dut._log.info(env.summary())
    env.check()


def delivered_bytes(side, msg_class):
    return sum(len(message) for message in side.delivered[msg_class])


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def credits_one_class_held(dut):
    """B's class 1 sink is held while A sends on every class at x4. Class 1 stops on the lanes once its
    grant is used, and classes 0, 2 and 3 each deliver at least the rate they had with all four
    classes sharing the link, since the packer picks round robin among the classes that have credit.
    Once the sink is released every message is delivered in order and every class has its full grant
    again."""
    env = await start_pair(dut, seed=SEED + 902, max_cycles=200_000)
    ledger = CreditLedger(env)
    held = 1
    window = 4_000
    feeder = Feeder(env, env.a)
    await env.cycles(2_000)

    before = [delivered_bytes(env.b, c) for c in range(4)]
    await env.cycles(window)
    shared = [delivered_bytes(env.b, c) - before[c] for c in range(4)]

    env.b.sinks[held].pause = True
    await env.cycles(2_000)
    rows_before = ledger.snapshot()[env.mon_ab.name][0][held]
    before = [delivered_bytes(env.b, c) for c in range(4)]
    await env.cycles(window)
    alone = [delivered_bytes(env.b, c) - before[c] for c in range(4)]
    rows_after = ledger.snapshot()[env.mon_ab.name][0][held]
    dut._log.info(f"bytes per class in {window} cycles: all classes {shared}, class {held} held {alone}")
    if rows_after != rows_before:
        env.fail(f"class {held} used {rows_after - rows_before} more rows with its far sink held and its grant used")
    outstanding = ledger.granted[env.mon_ab.name][held] - ledger.used[env.mon_ab.name][held]
    if outstanding >= START_ROWS:
        env.fail(f"class {held} stopped with {outstanding} rows of grant left, enough to start a message")
    for msg_class in range(4):
        if msg_class != held and alone[msg_class] < shared[msg_class]:
            env.fail(
                f"class {msg_class} delivered {alone[msg_class]} bytes in {window} cycles with class {held} held, "
                f"below the {shared[msg_class]} it had with all four classes busy"
            )

    env.b.sinks[held].pause = False
    feeder.running = False
    await wait_quiet(env, ledger, "after the release")
    check_streams(env)
    dut._log.info(env.summary())
    env.check()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def degrade_mark_kept_across_retrain(dut):
    """A->B lane 1 carries random bit errors at 3e-4 with B's degrade window at 4,096 cycles and its
    threshold at 16 bytes, so B marks lane 1 and the link retrains at x2 with A sending on lanes 2-3.
    The errors then stop and CTRL.RETRAIN on A retrains the link, which must come back at x2 on the
    same lanes, because a degrade mark is cleared only by a restart or by disabling the link.
    CTRL.RESTART on B, with the traffic delivered, clears the mark and the link comes back at x4.
    Every message is delivered once and in order."""
    env = await start_pair(dut, seed=SEED + 903, max_cycles=300_000)
    await env.b.write(REG_DEGRADE_WINDOW, 4096)
    await env.b.write(REG_DEGRADE_THRESHOLD, 16)
    env.ab.set_bit_error_rate(3e-4, lanes_hit=(1,))
    feeders = [Feeder(env, env.a), Feeder(env, env.b)]
    took = await wait_counter(env, env.b, "DEGRADES", 1, 20_000, "a degrade at B", step=32)
    dut._log.info(f"B marked a lane {took} cycles after the errors began")
    env.ab.set_bit_error_rate(0.0)
    await env.b.write(REG_DEGRADE_THRESHOLD, DEFAULT_DEGRADE_THRESHOLD)
    await env.wait_up_both(limit=40_000)
    await check_lanes(env, "after the degrade", [2, 3], [0, 1], 0b1101, 0b1111, degraded=0b0010)
    await run_until_new_flits(env, 100, 20_000)

    await env.a.write(REG_CTRL, CTRL_RETRAIN)
    await wait_state(env, env.a, tuple(s for s in range(7) if s != STATE_UP), 200, "A leaving up", step=4)
    took = await env.wait_up_both(limit=40_000)
    dut._log.info(f"up again {took} cycles after CTRL.RETRAIN")
    await check_lanes(env, "after CTRL.RETRAIN", [2, 3], [0, 1], 0b1101, 0b1111, degraded=0b0010)
    await run_until_new_flits(env, 100, 20_000)
    for feeder in feeders:
        feeder.running = False
    await env.drain(limit=60_000)
    await env.cycles(1_000)

    await env.b.write(REG_CTRL, CTRL_RESTART)
    await wait_state(env, env.b, (STATE_LOCK,), 200, "B in lock", step=4)
    took = await env.wait_up_both(limit=60_000)
    dut._log.info(f"up again {took} cycles after CTRL.RESTART on B")
    await check_lanes(env, "after CTRL.RESTART", [0, 1, 2, 3], [0, 1, 2, 3], 0b1111, 0b1111)
    await env.traffic(env.a, 6)
    await env.traffic(env.b, 6)
    await env.drain(limit=60_000)

    check_streams(env)
    counters = {side.name: await side.counters() for side in (env.a, env.b)}
    for side in (env.a, env.b):
        env.log.info(f"{side.name} counters {counters[side.name]}")
    # B retrains for the mark and after A's CTRL.RETRAIN, and its restart goes to lock without a
    # retrain. A retrains after B, for its own CTRL.RETRAIN and on B's lock blocks after the restart.
    expected = {
        "A": {"DEGRADES": 0, "RETRAINS": 3, "SESSION_ENDS": 1, "RETRY_DISCARDED": 0, "INGRESS_DROPS": 0},
        "B": {"DEGRADES": 1, "RETRAINS": 2, "SESSION_ENDS": 1, "RETRY_DISCARDED": 0, "INGRESS_DROPS": 0},
    }
    for name, wanted in expected.items():
        for counter, value in wanted.items():
            if counters[name][counter] != value:
                env.fail(f"{name} {counter} reads {counters[name][counter]}, expected {value}")
    dut._log.info(env.summary())
    env.check()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def retrain_mid_goback(dut):
    """A->B flit 60 and its selective replay are lost with every class of both sides busy at x4, so
    B's hold buffer overflows and A goes back. Once eight flits of that go-back have left A,
    CTRL.RETRAIN is written to B. The retrain clears the go-back, and the go-back from B's expected
    number at link-up must deliver every message once and in order. The credit ledger must hold
    throughout, every class must have its grant back once the link is quiet, and the statistics
    must agree with the lanes as in lane_loss_every_class, with one retrain each."""
    env = await start_pair(dut, seed=SEED + 904, max_cycles=300_000)
    ledger = CreditLedger(env)
    follow_replay_timers(env)
    corrupter = FlitCorrupter(seq=60, times=2)
    base = env.mon_ab.counts["goback_flits"]
    started = []

    def watch_goback(monitor, info):
        if len(corrupter.hits) == 2 and not started and monitor.counts["goback_flits"] - base >= 8:
            started.append((monitor.cycle, info["parsed"].seq))

    env.mon_ab.policies += [corrupter, watch_goback]
    feeders = [Feeder(env, env.a), Feeder(env, env.b)]
    await wait_for(env, lambda: started, 30_000, "eight flits of a go-back after flit 60 was lost twice")
    await env.b.write(REG_CTRL, CTRL_RETRAIN)
    dut._log.info(f"CTRL.RETRAIN written to B from cycle {started[0][0]}, as flit {started[0][1]} of the go-back left A")
    await wait_state(env, env.b, tuple(s for s in range(7) if s != STATE_UP), 200, "B leaving up", step=4)
    took = await env.wait_up_both(limit=40_000)
    dut._log.info(f"up again {took} cycles later")
    await run_until_new_flits(env, 200, 20_000)
    for feeder in feeders:
        feeder.running = False
    await wait_quiet(env, ledger, "after the retrain")

    check_streams(env)
    await check_statistics(
        env,
        retrains=1,
        block_errors={"A": [0] * 4, "B": [0] * 4},
        events=("DUPLICATES", "HOLD_OVERFLOWS", "HOLD_OVERFLOW"),
    )
    dut._log.info(env.summary())
    env.check()


RETRAIN_WRITES = 12
# CTRL.RETRAIN goes out this many cycles after both sides are up again, drawn from its own generator
RETRAIN_DELAY = (200, 4_000)


async def stop_and_drain(env, feeders):
    for feeder in feeders:
        feeder.running = False
    await env.drain(limit=60_000)
    await env.cycles(1_000)


def lane_counts_now(env):
    return {
        monitor.name: (monitor.counts["new_payload"], monitor.counts["goback_replays"], hidden_gobacks_allowed(monitor))
        for monitor in (env.mon_ab, env.mon_ba)
    }


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def flits_sent_across_retrains(dut):
    """x4 with every class of both sides busy and every output ready. CTRL.RETRAIN is written twelve
    times, to A and B in turn, each at a random cycle under traffic, and the link comes back after
    each, at x4 after the last. Between a read of the counters on the quiet link before the first
    write and one after the last link-up, each side's FLITS_SENT must grow by the new flit numbers
    its lanes carried, also those that a retrain flushed before they left, and the far
    FLITS_RECEIVED by the same. REPLAYS_GOBACK is held to the lanes as in lane_loss_every_class, and
    every message is delivered once and in order."""
    env = await start_pair(dut, seed=SEED + 905, max_cycles=400_000)
    follow_replay_timers(env)
    rng = random.Random(SEED + 905)
    feeders = [Feeder(env, env.a), Feeder(env, env.b)]
    await run_until_new_flits(env, 100, 20_000)
    await stop_and_drain(env, feeders)
    before = {side.name: await side.counters() for side in (env.a, env.b)}
    lanes_before = lane_counts_now(env)

    feeders = [Feeder(env, env.a), Feeder(env, env.b)]
    for index in range(RETRAIN_WRITES):
        side = (env.a, env.b)[index % 2]
        await env.cycles(rng.randrange(*RETRAIN_DELAY))
        written = env.cycle
        await side.write(REG_CTRL, CTRL_RETRAIN)
        await wait_state(env, side, tuple(s for s in range(7) if s != STATE_UP), 200, f"{side.name} leaving up", step=4)
        took = await env.wait_up_both(limit=40_000)
        dut._log.info(f"CTRL.RETRAIN {index + 1} on {side.name} at cycle {written}, up again {took} cycles later")
    await run_until_new_flits(env, 100, 20_000)
    await stop_and_drain(env, feeders)
    after = {side.name: await side.counters() for side in (env.a, env.b)}
    lanes_after = lane_counts_now(env)
    await check_lanes(env, "after the retrains", [0, 1, 2, 3], [0, 1, 2, 3], 0b1111, 0b1111)

    check_streams(env)
    grown = {
        name: {counter: after[name][counter] - before[name][counter] for counter in after[name]} for name in after
    }
    for side, monitor in ((env.a, env.mon_ab), (env.b, env.mon_ba)):
        carried, gobacks, allowed = (now - then for now, then in zip(lanes_after[monitor.name], lanes_before[monitor.name]))
        mine = grown[side.name]
        env.log.info(
            f"{side.name} across the retrains: FLITS_SENT +{mine['FLITS_SENT']}, REPLAYS_GOBACK "
            f"+{mine['REPLAYS_GOBACK']}; {monitor.name} carried {carried} new flits and {gobacks} go-backs, "
            f"and allows {allowed} go-backs that the lanes do not show"
        )
        check_sent_counts(env, side, mine, grown[side.peer.name], carried, gobacks, allowed)
        if mine["RETRAINS"] != RETRAIN_WRITES:
            env.fail(f"{side.name} RETRAINS grew by {mine['RETRAINS']}, expected {RETRAIN_WRITES}")
    dut._log.info(env.summary())
    env.check()


# pytest entry points

LANE_LOSS_TESTS = [
    "lane_loss_every_class",
    "lane_loss_return_widen",
    "credits_one_class_held",
    "degrade_mark_kept_across_retrain",
    "retrain_mid_goback",
    "flits_sent_across_retrains",
]


@pytest.mark.parametrize("testcase", LANE_LOSS_TESTS)
def test_lane_loss_credits(testcase):
    from test_top import PAIR_SOURCES, run_top

    run_top("top_pair", "um_pair_tb", PAIR_SOURCES, testcase, test_module="test_lane_loss_credits")
