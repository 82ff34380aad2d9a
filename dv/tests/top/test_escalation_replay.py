"""The replay that brings A's replay count to LIMITS.ESCALATE leaves the lanes whole before the retrain."""

import os
import sys
from pathlib import Path

import cocotb
import pytest

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import modelpath  # noqa: E402,F401

from channel import LANE_LATENCY, forge_link_control  # noqa: E402
from env import REG_CTRL, REG_LIMITS, REG_REPLAY_TIMER, Env, TestFailure  # noqa: E402
from model import fec  # noqa: E402
from model.flit import KIND_ACK, KIND_NAK, TYPE_IDLE, TYPE_PAYLOAD  # noqa: E402
from model.replay import at_or_after, seq_add, seq_diff  # noqa: E402
from test_top import SEED  # noqa: E402

ESCALATE = int(os.environ.get("UM_ESCALATE", "3"))
WIDTH = int(os.environ.get("UM_ESCALATE_WIDTH", "4"))
STATE_RETRAIN = 5
NAK_TIMER_DEFAULT = 0x200
# No replay time-out in the selective case, and one about two round trips long in the go-back case
REPLAY_TIMER_OFF = 0xFFFF
REPLAY_TIMER_SHORT = 300
# B's CTRL at x2 and x1: LANES 0x3 or 0x1 with ENABLE and RESTART. A keeps every lane allowed, so its
# retrain switches on the lanes that the link does not use, within the flit in progress.
CTRL_B = {2: 0x33, 1: 0x13}
# A NAK must come more than one round trip (ROUND_TRIP, 160, 208 and 304 by default) after the
# replay of the one before, or A ignores it as recently replayed
NAK_SPACING = {4: 240, 2: 360, 1: 480}[WIDTH]
# from a NAK's last word at A's PHY inputs to the replay's first word on A's lanes
REPLAY_WINDOW = {4: 120, 2: 150, 1: 180}[WIDTH]
RETRAIN_WAIT = 4_000
# REPLAY_TIMER.REPLAY at reset. With B's ACKs held a few flits into A's traffic, about 40 flits are
# outstanding at x1 when it runs out, so a go-back from A takes longer than the timer.
REPLAY_TIMER_RESET = 0x400
HELD_AHEAD = 4
HELD_MESSAGES = 16
OUTLAST_WAIT = 12_000


class SetupError(TestFailure):
    pass


def limits(escalate, lock_miss=4, check_pass=4, pause_timeout=16):
    return escalate | lock_miss << 4 | check_pass << 8 | pause_timeout << 16


class Forger:
    """Rewrites the link control of every B->A idle and payload flit into an ACK of A - 1, and, while
    `naks_left` is above zero, one flit in every NAK_SPACING cycles into a selective NAK of A."""

    def __init__(self, oldest):
        self.oldest = oldest
        self.active = True
        self.naks_left = 0
        self.last_nak = None
        self.naks = []  # cycle of each forged NAK's last word at A's PHY inputs

    def __call__(self, monitor, info):
        parsed = info["parsed"]
        if not self.active or parsed.flit_type not in (TYPE_IDLE, TYPE_PAYLOAD):
            return
        cycle = info["cycles"][-1]
        if self.naks_left and (self.last_nak is None or cycle - self.last_nak >= NAK_SPACING):
            forge_link_control(monitor, info, KIND_NAK, self.oldest)
            self.naks_left -= 1
            self.last_nak = cycle
            self.naks.append(cycle + 1 + LANE_LATENCY)
            return
        forge_link_control(monitor, info, KIND_ACK, seq_add(self.oldest, -1))


class AckHolder:
    """Lets B's ACKs reach A up to `held - 1`, and from then on rewrites the link control of every B->A
    idle and payload flit into an ACK of `held - 1`, so A frees nothing from `held` on."""

    def __init__(self, held):
        self.last = seq_add(held, -1)
        self.active = True
        self.holding = False

    def __call__(self, monitor, info):
        parsed = info["parsed"]
        if not self.active or parsed.flit_type not in (TYPE_IDLE, TYPE_PAYLOAD):
            return
        control = parsed.link_control
        if not self.holding and control.kind == KIND_ACK and not at_or_after(control.seq, self.last):
            return
        self.holding = True
        if control.kind != KIND_ACK or control.seq != self.last:
            forge_link_control(monitor, info, KIND_ACK, self.last)


class OldestWatch:
    """Every copy of payload flit `seq` that starts on A's lanes, whole or cut short by the lane monitor's
    account, and the cycle of A's first retrain block."""

    def __init__(self, monitor, seq):
        self.monitor = monitor
        self.seq = seq
        self.original = None
        self.first = None  # first-word cycle of the original
        self.whole = {}  # first-word cycle of a later copy that left whole -> list of faults
        self.retrain_cycle = None
        observe = monitor.observe

        def watched(words, idle, cycle):
            observe(words, idle, cycle)
            if self.retrain_cycle is None and monitor.state == STATE_RETRAIN:
                self.retrain_cycle = cycle

        monitor.observe = watched
        monitor.policies.append(self._flit)

    @property
    def starts(self):
        """First-word cycles of every copy, the original first."""
        cut = [slot["cycle"] for slot in self.monitor.cut_flits if slot["type"] == TYPE_PAYLOAD and slot["seq"] == self.seq]
        return sorted(([] if self.first is None else [self.first]) + list(self.whole) + cut)

    def _flit(self, monitor, info):
        parsed = info["parsed"]
        if parsed.flit_type != TYPE_PAYLOAD or parsed.seq != self.seq:
            return
        clean = parsed.raw
        body = clean[0:2] + clean[6:242]
        if self.original is None:
            self.original = body
            self.first = info["cycles"][0]
            return
        faults = []
        if not parsed.crc_ok:
            faults.append("CRC wrong")
        if fec.rs_encode_flit(clean) != clean:
            faults.append("check symbols wrong")
        if body != self.original:
            faults.append("header or payload differs from the first transmission")
        self.whole[info["cycles"][0]] = faults

    def replays_before_retrain(self):
        """First-word cycles of the replays that started before A's first retrain block."""
        end = self.retrain_cycle
        return [cycle for cycle in self.starts[1:] if end is None or cycle < end]


async def start_pair(dut, seed, replay_timer):
    env = Env(dut, mode="pair", seed=seed)
    await env.start(max_cycles=90_000)
    if WIDTH != 4:
        await env.b.write(REG_CTRL, CTRL_B[WIDTH])
    took = await env.wait_up_both(limit=40_000)
    dut._log.info(f"link up with a confirmed session {took} cycles after the checks began")
    for side in (env.a, env.b):
        status = await side.status()
        if status["tx_width"] != WIDTH or status["rx_width"] != WIDTH or status["tx_map"] != status["rx_map"]:
            raise SetupError(f"setup: {side.name} is up with {status}, expected x{WIDTH} on one lane set both ways")
    await env.a.write(REG_LIMITS, limits(ESCALATE))
    await env.a.write(REG_REPLAY_TIMER, NAK_TIMER_DEFAULT << 16 | replay_timer)
    env.mon_ab.replay_timeout = replay_timer

    # a few flits freed by ACKs first, so that A is not zero
    await env.traffic(env.a, 2, sizes=(64, 256), classes=(0, 1))
    await env.drain(limit=20_000)
    start = env.cycle
    while env.mon_ab.acked_early != env.mon_ab.next_seq:
        if env.cycle - start > 5_000:
            raise TestFailure("A's flits not acknowledged before the forged link control starts")
        await env.cycles(64)
    return env


def goback_causes(monitor):
    """Records the cause of every go-back that the lane monitor classifies."""
    causes = []
    start_goback = monitor._start_goback

    def recorded(seq, when, cause):
        causes.append((seq, when, cause))
        start_goback(seq, when, cause)

    monitor._start_goback = recorded
    return causes


def wire_counts(monitor, causes):
    counts = monitor.counts
    return {
        "REPLAYS_SELECTIVE": counts["selective_replays"],
        "REPLAYS_GOBACK": counts["goback_replays"],
        "REPLAY_TIMEOUTS": sum(1 for _, _, cause in causes if cause == "timer"),
    }


def check_counters(env, before, after, wire_before, wire_after):
    for name in ("REPLAYS_SELECTIVE", "REPLAYS_GOBACK", "REPLAY_TIMEOUTS"):
        counted = after[name] - before[name]
        seen = wire_after[name] - wire_before[name]
        if counted != seen:
            env.fail(f"A's {name} went up by {counted}, and the lanes carried {seen} up to the retrain")
    escalations = after["ESCALATIONS"] - before["ESCALATIONS"]
    if escalations != 1:
        env.fail(f"A counts {escalations} escalations, expected 1")


def check_replays(env, watch, replays, what):
    for cycle in replays:
        faults = watch.whole.get(cycle)
        if faults is None:
            env.fail(f"the replay of {watch.seq} from cycle {cycle} {what} left A's lanes cut short")
        elif faults:
            env.fail(f"the replay of {watch.seq} from cycle {cycle} {what}: {', '.join(faults)}")


async def wait_retrain(env, watch, what):
    start = env.cycle
    while watch.retrain_cycle is None:
        if env.cycle - start > RETRAIN_WAIT:
            raise TestFailure(f"A's blocks show no retrain within {RETRAIN_WAIT} cycles of {what}")
        await env.cycles(16)


async def finish(env, forger):
    # The counters are read during the retrain, before the link-up go-back
    after = await env.a.counters()
    forger.active = False
    await env.wait_up_both(limit=30_000)
    await env.drain(limit=30_000)
    return after


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def escalation_selective_replay(dut):
    """B's link control reaching A is rewritten into ACKs of A - 1 and, every NAK_SPACING cycles, a selective NAK
    of A, LIMITS.ESCALATE times. Every NAK gets its replay of A, and the one that brings the count to the
    limit leaves whole before A retrains. The replay counters match the lanes."""
    env = await start_pair(dut, SEED + 301 + ESCALATE, REPLAY_TIMER_OFF)
    monitor = env.mon_ab
    oldest = monitor.next_seq
    forger = Forger(oldest)
    env.mon_ba.policies.append(forger)
    watch = OldestWatch(monitor, oldest)
    causes = goback_causes(monitor)
    before = await env.a.counters()
    wire_before = wire_counts(monitor, causes)

    await env.traffic(env.a, 3, sizes=(64, 256), classes=(0,))
    start = env.cycle
    while watch.original is None:
        if env.cycle - start > 5_000:
            raise TestFailure(f"flit {oldest} not sent")
        await env.cycles(8)
    forger.naks_left = ESCALATE
    while forger.naks_left:
        await env.cycles(16)
    await wait_retrain(env, watch, f"NAK {ESCALATE} of {oldest}")
    wire_after = wire_counts(monitor, causes)
    after = await finish(env, forger)

    replays = watch.replays_before_retrain()
    dut._log.info(
        f"x{WIDTH}, LIMITS.ESCALATE {ESCALATE}: NAKs of {oldest} at A's PHY inputs {forger.naks}, replays of {oldest} "
        f"started {watch.starts[1:]}, whole {sorted(watch.whole)}, first retrain block {watch.retrain_cycle}"
    )
    dut._log.info(f"A counters before {before}")
    dut._log.info(f"A counters in the retrain {after}")
    if len(replays) != ESCALATE:
        env.fail(
            f"{len(replays)} replays of {oldest} left A's lanes before the retrain for {ESCALATE} selective "
            f"NAKs, expected {ESCALATE} (LIMITS.ESCALATE {ESCALATE})"
        )
    for index, nak in enumerate(forger.naks):
        answered = [cycle for cycle in replays if nak < cycle <= nak + REPLAY_WINDOW]
        if len(answered) != 1:
            env.fail(f"NAK {index + 1} of {oldest} at A in cycle {nak} is followed by {len(answered)} replays")
    check_replays(env, watch, replays, "before the retrain")
    check_counters(env, before, after, wire_before, wire_after)
    env.check()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def escalation_timer_goback(dut):
    """B's link control reaching A is rewritten into ACKs of A - 1 only, and REPLAY_TIMER.REPLAY is 300.
    The timer goes back from A LIMITS.ESCALATE times, and the first flit of the go-back that brings the
    count to the limit leaves whole before A retrains. The replay counters match the lanes."""
    env = await start_pair(dut, SEED + 311 + ESCALATE, REPLAY_TIMER_SHORT)
    monitor = env.mon_ab
    oldest = monitor.next_seq
    forger = Forger(oldest)
    env.mon_ba.policies.append(forger)
    watch = OldestWatch(monitor, oldest)
    causes = goback_causes(monitor)
    before = await env.a.counters()
    wire_before = wire_counts(monitor, causes)

    await env.traffic(env.a, 3, sizes=(64, 256), classes=(0,))
    await wait_retrain(env, watch, "the traffic")
    wire_after = wire_counts(monitor, causes)
    after = await finish(env, forger)

    replays = watch.replays_before_retrain()
    timer = [(seq, when) for seq, when, cause in causes if cause == "timer"]
    dut._log.info(
        f"x{WIDTH}, LIMITS.ESCALATE {ESCALATE}: go-backs from the timer {timer}, replays of {oldest} started "
        f"{watch.starts[1:]}, whole {sorted(watch.whole)}, first retrain block {watch.retrain_cycle}, "
        f"{seq_diff(monitor.next_seq, oldest)} flits sent from {oldest}"
    )
    dut._log.info(f"A counters before {before}")
    dut._log.info(f"A counters in the retrain {after}")
    if len(replays) != ESCALATE:
        env.fail(
            f"{len(replays)} go-backs from {oldest} started on A's lanes before the retrain, expected "
            f"{ESCALATE} (LIMITS.ESCALATE {ESCALATE})"
        )
    if any(seq != oldest for seq, _ in timer):
        env.fail(f"timer go-backs not from {oldest}: {timer}")
    check_replays(env, watch, replays, "before the retrain")
    check_counters(env, before, after, wire_before, wire_after)
    env.check()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def timer_goback_outlasting_the_timer(dut):
    """B's ACKs stop a few flits into A's traffic at x1, so about 40 flits are outstanding when A's
    replay timer runs out, and the go-back from A takes longer than the timer's 1,024 cycles. The timer
    then starts a go-back from A while the one before still runs, until the replay count reaches
    LIMITS.ESCALATE and A retrains. The lane monitor takes each for a timer go-back, and the replay
    counters match the lanes."""
    env = await start_pair(dut, SEED + 331 + ESCALATE, REPLAY_TIMER_RESET)
    monitor = env.mon_ab
    held = seq_add(monitor.next_seq, HELD_AHEAD)
    holder = AckHolder(held)
    env.mon_ba.policies.append(holder)
    watch = OldestWatch(monitor, held)
    causes = goback_causes(monitor)
    restarts = []
    start_goback = monitor._start_goback

    def recorded(seq, when, cause):
        running = monitor.goback_next
        if running is not None:
            restarts.append((seq, when, cause, seq_diff(running, seq), seq_diff(monitor.next_seq, seq)))
        start_goback(seq, when, cause)

    monitor._start_goback = recorded
    before = await env.a.counters()
    wire_before = wire_counts(monitor, causes)

    await env.traffic(env.a, HELD_MESSAGES, sizes=(512,))
    start = env.cycle
    while watch.retrain_cycle is None:
        if env.cycle - start > OUTLAST_WAIT:
            raise TestFailure(f"A's blocks show no retrain within {OUTLAST_WAIT} cycles of the traffic")
        await env.cycles(16)
    wire_after = wire_counts(monitor, causes)
    after = await finish(env, holder)

    timer = [(seq, when) for seq, when, cause in causes if cause == "timer"]
    dut._log.info(
        f"x{WIDTH}, LIMITS.ESCALATE {ESCALATE}, ACKs held at {held}: go-backs from the timer {timer}, of which "
        f"these started while a go-back ran (number, cycle, cause, flits sent, flits outstanding) {restarts}, "
        f"first retrain block {watch.retrain_cycle}, at most {monitor.counts['max_outstanding']} outstanding"
    )
    dut._log.info(f"A counters before {before}")
    dut._log.info(f"A counters in the retrain {after}")
    if not any(cause == "timer" for _, _, cause, _, _ in restarts):
        env.fail("no timer go-back from A started while an earlier go-back still had flits to send")
    if any(seq != held for seq, _ in timer):
        env.fail(f"timer go-backs not from {held}: {timer}")
    check_counters(env, before, after, wire_before, wire_after)
    env.check()


# pytest entry points

ESCALATION_TESTS = ["escalation_selective_replay", "escalation_timer_goback"]
# (width, LIMITS.ESCALATE)
ESCALATION_CASES = [(4, 2), (4, 3), (4, 4), (2, 3), (1, 3)]


@pytest.mark.parametrize("width, escalate", ESCALATION_CASES, ids=[f"x{w}-{e}" for w, e in ESCALATION_CASES])
@pytest.mark.parametrize("testcase", ESCALATION_TESTS)
def test_escalation_replay(testcase, width, escalate):
    from test_top import PAIR_SOURCES, run_top

    run_top("top_pair", "um_pair_tb", PAIR_SOURCES, testcase,
            {"UM_ESCALATE": str(escalate), "UM_ESCALATE_WIDTH": str(width)}, test_module="test_escalation_replay")


def test_timer_goback_outlasting_the_timer():
    from test_top import PAIR_SOURCES, run_top

    run_top("top_pair", "um_pair_tb", PAIR_SOURCES, "timer_goback_outlasting_the_timer",
            {"UM_ESCALATE": "3", "UM_ESCALATE_WIDTH": "1"}, test_module="test_escalation_replay")
