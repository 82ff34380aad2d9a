"""Directed top-level corner cases: resets and restarts, late and dead lanes, degrade, lost link control."""

import sys
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import modelpath  # noqa: E402,F401

from channel import LANE_LATENCY, fail_crc, forge_link_control  # noqa: E402
from env import (  # noqa: E402
    REG_COUNTERS,
    REG_CTRL,
    REG_DEGRADE_THRESHOLD,
    REG_DEGRADE_WINDOW,
    REG_LANE_BLOCK_ERRORS,
    REG_LIMITS,
    REG_OCCUPANCY,
    REG_RECEIVE_DISCARDED,
    REG_REPLAY_TIMER,
    REG_ROUND_TRIP,
    REG_TRAIN_TIMEOUT,
    RESET_DELAY,
    STATE_NAMES,
    Env,
    TestFailure,
)
from model.flit import KIND_ACK, KIND_GOBACK, KIND_NAK, TYPE_IDLE, TYPE_PAYLOAD  # noqa: E402
from model.replay import at_or_after, seq_add, seq_diff  # noqa: E402
from test_top import SEED, FlitCorrupter, corrupt_codeword  # noqa: E402

CTRL_RUN = 0xF1
CTRL_RESTART = 0xF3
CTRL_RETRAIN = 0xF5
STATE_EXCHANGE = 2
STATE_UP = 4
COUNTER_SESSION_ENDS = 19
COUNTER_DEGRADES = 18
TRAIN_TIMEOUT_RESET = 0x4000
TRAIN_TIMEOUT_CHANGED = 0x5000
# Reads of OCCUPANCY, 64 cycles apart, allowed for the last ACK to come back (about four round trips)
ACK_SETTLE_READS = 8


def limits(escalate=8, lock_miss=4, check_pass=4, pause_timeout=16):
    return escalate | lock_miss << 4 | check_pass << 8 | pause_timeout << 16


def marks(side):
    return [len(sent) for sent in side.sent]


async def start_pair(dut, seed, max_cycles, setup=None, up_limit=30_000, **channel):
    env = Env(dut, mode="pair", seed=seed, **channel)
    if setup is not None:
        setup(env)
    await env.start(max_cycles=max_cycles)
    took = await env.wait_up_both(limit=up_limit)
    dut._log.info(f"link up with a confirmed session {took} cycles after the checks began")
    return env


async def counter(side, index):
    return await side.read(REG_COUNTERS + 4 * index)


async def wait_for(env, condition, limit, what):
    start = env.cycle
    while not condition():
        if env.cycle - start > limit:
            raise TestFailure(f"{what} not seen within {limit} cycles")
        await env.cycles(1)
    return env.cycle - start


async def wait_counter(env, side, index, at_least, limit, what, step=64):
    start = env.cycle
    while await counter(side, index) < at_least:
        if env.cycle - start > limit:
            raise TestFailure(f"{what} not seen within {limit} cycles")
        await env.cycles(step)
    return env.cycle - start


async def wait_state(env, side, condition, limit, what, step=16):
    start = env.cycle
    while not condition((await side.status())["state"]):
        if env.cycle - start > limit:
            raise TestFailure(f"{what} not seen within {limit} cycles")
        await env.cycles(step)
    return env.cycle - start


def up_flits(monitor):
    return monitor.counts["idle"] + monitor.counts["payload"]


async def first_up_side(env, limit=30_000):
    """The first side whose transmitter sends an idle or payload flit, which only an up side does."""
    base_ab, base_ba = up_flits(env.mon_ab), up_flits(env.mon_ba)
    await wait_for(
        env,
        lambda: up_flits(env.mon_ab) > base_ab or up_flits(env.mon_ba) > base_ba,
        limit,
        "an idle or payload flit",
    )
    return env.a if up_flits(env.mon_ab) > base_ab else env.b


async def check_same_width(env, label, allowed=(2, 4)):
    a = await env.a.status()
    b = await env.b.status()
    widths = {a["tx_width"], a["rx_width"], b["tx_width"], b["rx_width"]}
    dut = env.dut
    dut._log.info(f"{label}: A {a}, B {b}")
    if len(widths) != 1 or widths.pop() not in allowed:
        env.fail(
            f"{label}: widths differ or are not in {allowed}: A tx {a['tx_width']} rx {a['rx_width']}, "
            f"B tx {b['tx_width']} rx {b['rx_width']}"
        )
    if a["tx_map"] != b["rx_map"] or b["tx_map"] != a["rx_map"]:
        env.fail(
            f"{label}: lane maps disagree: A tx {a['tx_map']} rx {a['rx_map']}, "
            f"B tx {b['tx_map']} rx {b['rx_map']}"
        )
    return a, b


async def check_outputs_in_reset(env, side, after=2):
    """Sample the ports `after` cycles into a reset of `side`: nothing accepted or offered, lanes idle."""
    await FallingEdge(env.dut.clk)
    await env.cycles(after)
    wrong = await open_ports(env, side)
    if env.in_reset[side.name] is not True:
        env.fail(f"{side.name} left reset before its outputs were sampled")
    if wrong:
        env.fail(f"{side.name} in reset drives {wrong}")


async def open_ports(env, side):
    """The ports of `side` that are open in this cycle, with what they drive."""
    dut = env.dut
    await ReadOnly()
    prefix = side.prefix
    seen = {
        "phy_tx_idle": int(side.tx_idle.value),
        "phy_tx_data": int(side.tx_data.value.to_unsigned() != 0),
        "apb_pready": int(getattr(dut, f"{prefix}apb_pready").value),
        "irq": int(getattr(dut, f"{prefix}irq").value),
    }
    for index in range(4):
        seen[f"s_axis{index}_tready"] = int(getattr(dut, f"{prefix}s_axis{index}_tready").value)
        seen[f"m_axis{index}_tvalid"] = int(getattr(dut, f"{prefix}m_axis{index}_tvalid").value)
    return {name: value for name, value in seen.items() if value != (0xF if name == "phy_tx_idle" else 0)}


def message_lost_check(env, side, counters, what):
    """A side whose stream lost messages must have counted discarded flits or messages."""
    lost = sum(side.skipped)
    if lost and not (counters["RETRY_DISCARDED"] or counters["INGRESS_DROPS"]):
        env.fail(f"{side.name} lost {lost} messages {what} but counts no discarded flit or message")


# Second plan review, case 1


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def corners_short_reset_under_traffic(dut):
    """A is reset for four cycles while B keeps sending. B must end its session and count it, both sides
    come back up, and every message A offered after its reset and every message B offered in the new
    session is delivered once. One run of each stream may be lost at the session end."""
    env = await start_pair(dut, seed=SEED + 1, max_cycles=60_000)
    env.a.gaps_allowed = env.b.gaps_allowed = 1
    await env.traffic(env.a, 6)
    await env.traffic(env.b, 16)
    await env.cycles(1000)
    at_reset_b = marks(env.b)
    reset_cycle = env.cycle
    cocotb.start_soon(check_outputs_in_reset(env, env.a))
    await env.reset(env.a, cycles=4)
    after_reset_a = marks(env.a)
    await env.traffic(env.a, 3)
    await env.traffic(env.b, 4)
    await wait_for(env, lambda: env.mon_ba.counts["session_resets"], 20_000, "B's blocks without a session")
    dut._log.info(f"B's blocks show no session {env.cycle - reset_cycle} cycles after A's reset")
    at_end_b = marks(env.b)
    took = await env.wait_up_both(limit=35_000)
    dut._log.info(f"up again {took} cycles after that")
    new_session_b = marks(env.b)
    await env.traffic(env.a, 3)
    await env.traffic(env.b, 3)
    await env.drain(limit=30_000)
    a = await env.a.counters()
    b = await env.b.counters()
    dut._log.info(f"A counters {a}")
    dut._log.info(f"B counters {b}")
    if b["SESSION_ENDS"] != 1:
        env.fail(f"B counts {b['SESSION_ENDS']} session ends after A's reset, expected 1")
    if "FAR_RESET" not in await env.b.irq_causes():
        env.fail("B's FAR_RESET interrupt cause is not set after A's reset")
    if a["SESSION_ENDS"]:
        env.fail(f"A counts {a['SESSION_ENDS']} session ends, but it had no session after its reset")
    env.check_tail_delivered(env.a, after_reset_a, "after A's reset ended")
    env.check_tail_delivered(env.b, new_session_b, "in the new session")
    message_lost_check(env, env.b, b, "at its session end")
    # the specification allows the loss of messages unacknowledged at the reset; B also takes
    # messages until it finds the reset, and those are lost with its retry buffer
    late = [
        sum(1 for index in range(at_reset_b[c], at_end_b[c]) if env.b.sent[c][index] not in env.a.delivered[c])
        for c in range(4)
    ]
    dut._log.info(f"lost A->B {env.a.skipped}, B->A {env.b.skipped}, of which B took {late} after A's reset")
    dut._log.info(env.summary())
    env.check()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def corners_one_cycle_reset(dut):
    """B's rst_n is low at a single clock edge under traffic. Every port of B is closed in the two
    cycles after that edge, while the units take their reset, the registers, link state and buffers
    of B read their reset values, A ends its session, and every message offered after the reset is
    delivered once. The ports may still be open in the cycle of the pulse itself, because the gate
    that closes them is a flop."""
    env = await start_pair(dut, seed=SEED + 5, max_cycles=60_000)
    env.a.gaps_allowed = env.b.gaps_allowed = 1
    await env.b.write(REG_TRAIN_TIMEOUT, TRAIN_TIMEOUT_CHANGED)
    await env.traffic(env.a, 16)
    await env.traffic(env.b, 16)
    await env.cycles(1000)

    # One-cycle pulse, with the ports watched until the block is out of reset
    await FallingEdge(dut.clk)
    env.b.rst_n.value = 0
    env.in_reset[env.b.name] = True
    for cycle in range(RESET_DELAY + 1):
        wrong = await open_ports(env, env.b)
        if wrong and cycle > 0:
            env.fail(f"B drives {wrong} in cycle {cycle} of a one-cycle reset")
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        if cycle == 0:
            env.b.rst_n.value = 1
            env.in_reset[env.b.name] = False
    after_reset_b = marks(env.b)

    # Reset values
    timeout = await env.b.read(REG_TRAIN_TIMEOUT)
    if timeout != TRAIN_TIMEOUT_RESET:
        env.fail(f"B's TRAIN_TIMEOUT reads {timeout:#x} after the reset, expected {TRAIN_TIMEOUT_RESET:#x}")
    status = await env.b.status()
    if status["state"] == STATE_UP or status["session"]:
        env.fail(f"B is {STATE_NAMES[status['state']]} with session {status['session']} right after its reset")
    occupancy = await env.b.read(REG_OCCUPANCY)
    if occupancy:
        env.fail(f"B's OCCUPANCY reads {occupancy:#x} right after its reset")

    await env.traffic(env.b, 3)
    took = await env.wait_up_both(limit=35_000)
    dut._log.info(f"up again {took} cycles after B's one-cycle reset")
    new_session_a = marks(env.a)
    await env.traffic(env.a, 3)
    await env.traffic(env.b, 3)
    await env.drain(limit=30_000)
    a = await env.a.counters()
    b = await env.b.counters()
    if a["SESSION_ENDS"] != 1 or b["SESSION_ENDS"]:
        env.fail(f"session ends A {a['SESSION_ENDS']} B {b['SESSION_ENDS']}, expected 1 and 0")
    if "FAR_RESET" not in await env.a.irq_causes():
        env.fail("A's FAR_RESET interrupt cause is not set after B's one-cycle reset")
    env.check_tail_delivered(env.b, after_reset_b, "after B's reset ended")
    env.check_tail_delivered(env.a, new_session_a, "in the new session")
    message_lost_check(env, env.a, a, "at its session end")
    dut._log.info(env.summary())
    env.check()


# Second plan review, case 3


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def corners_late_lane_lock(dut):
    """B's transmit lane 3 sends broken blocks from reset, so A's receive lane 3 locks late. It is healed
    first as A leaves lock, then, after a reset of both sides, so that its second good block lands
    when A's four-block-period lock guard runs out. Both sides must agree on one width and come up."""
    env = Env(dut, mode="pair", seed=SEED + 2)
    env.ba.corrupt_blocks(3)
    await env.start(max_cycles=60_000)

    # heal as A leaves lock
    await wait_state(env, env.a, lambda state: state not in (0, 1), 20_000, "A leaving lock")
    env.ba.heal_blocks(3)
    took = await env.wait_up_both(limit=25_000)
    dut._log.info(f"round 1: up {took} cycles after lane 3 healed as A left lock")
    await check_same_width(env, "round 1")
    await env.traffic(env.a, 3)
    await env.traffic(env.b, 3)
    await env.drain(limit=15_000)

    # heal about when A's lock guard expires
    env.ba.corrupt_blocks(3)
    await env.reset_both()
    start = env.cycle
    while not (await env.a.lane_status())["rx_good"]:
        if env.cycle - start > 10_000:
            raise TestFailure("no receive lane of A good after the second reset")
        await env.cycles(16)
    # blocks go out on every lane at once, so the third block after the first good lane is the one
    # whose successor, four periods after that lane became good, locks lane 3
    await env.cycles(2 * 1025 + 512)
    env.ba.heal_blocks(3)
    took = await env.wait_up_both(limit=25_000)
    dut._log.info(f"round 2: up {took} cycles after lane 3 healed near A's lock guard")
    await check_same_width(env, "round 2")
    await env.traffic(env.a, 3)
    await env.traffic(env.b, 3)
    await env.drain(limit=15_000)
    dut._log.info(env.summary())
    env.check()


# Second plan review, case 4


async def expect_lanes(env, label, a_mask, b_mask, dead_a, dead_b):
    """x2 with A sending on its lanes 2-3 and receiving on 0-1, reversed both ways, the frozen masks
    seen as FAR_GOOD at the far end, and the dead physical lanes never locked. RX_GOOD and LOCKED
    are live, and the far transmitter's unused lanes go idle from check on, so only the active
    lanes are required there."""
    a, b = await check_same_width(env, label, allowed=(2,))
    lanes_a = await env.a.lane_status()
    lanes_b = await env.b.lane_status()
    env.dut._log.info(f"{label}: lane status A {lanes_a}, B {lanes_b}")
    expected = {
        "A TX_MAP": (a["tx_map"], [2, 3]),
        "A RX_MAP": (a["rx_map"], [0, 1]),
        "B TX_MAP": (b["tx_map"], [0, 1]),
        "B RX_MAP": (b["rx_map"], [2, 3]),
        "A REVERSED": (a["reversed"], 1),
        "B REVERSED": (b["reversed"], 1),
        "A FAR_GOOD": (lanes_a["far_good"], b_mask),
        "B FAR_GOOD": (lanes_b["far_good"], a_mask),
        "A RX_GOOD on lanes 0-1": (lanes_a["rx_good"] & 0x3, 0x3),
        "B RX_GOOD on lanes 2-3": (lanes_b["rx_good"] & 0xC, 0xC),
        "A LOCKED on its dead lanes": (lanes_a["locked"] & dead_a, 0),
        "B LOCKED on its dead lanes": (lanes_b["locked"] & dead_b, 0),
    }
    for name, (seen, wanted) in expected.items():
        if seen != wanted:
            env.fail(f"{label}: {name} reads {seen}, expected {wanted}")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def corners_reversed_dead_lane(dut):
    """Reversed wiring both ways and the path from A's transmit lane 0 dead: x2, A sending on its lanes 2-3
    and receiving on 0-1. Then, from a reset of both sides, the return path of that connection (B's
    transmit lane 3) dead too: still x2 with the same lanes, never x1."""

    def setup(env):
        env.ab.kill(0)

    env = await start_pair(dut, seed=SEED + 3, max_cycles=60_000, setup=setup, reversed_lanes=(True, True))
    # B's physical lane 3 carries A's lane 0 and A's physical lane 0 carries B's lane 3
    await expect_lanes(env, "one way dead", a_mask=0xF, b_mask=0xE, dead_a=0, dead_b=0x8)
    await env.traffic(env.a, 4)
    await env.traffic(env.b, 4)
    await env.drain(limit=15_000)

    env.ba.kill(3)
    await env.reset_both()
    took = await env.wait_up_both(limit=30_000)
    dut._log.info(f"up {took} cycles after the reset with both directions of the connection dead")
    await expect_lanes(env, "both ways dead", a_mask=0x7, b_mask=0xE, dead_a=0x1, dead_b=0x8)
    await env.traffic(env.a, 4)
    await env.traffic(env.b, 4)
    await env.drain(limit=15_000)
    dut._log.info(env.summary())
    env.check()


# Second plan review, case 5


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def corners_noise_lane_degrade(dut):
    """A->B lane 1 turns to noise (random words, valid and signal detect high) at x4 under traffic. Only
    B's lane 1 is marked degraded, the link retrains at x2 on lanes 2-3 towards B, and nothing is lost.

    Registers are set on both sides to keep the run short and to let the degrade count decide:
    every flit fails with a noise lane, so only block errors count (8 each, one per block period).
    With the default window and threshold that can never cross (64 blocks give 512 of 2,048), so the
    window is 16,384 cycles and the threshold 16, crossed at the third block error, and the threshold
    returns to its default once the lane is marked. LOCK_MISS is 15
    so that the lane stays locked until then (at the default 4 the lane unlocks first whenever a
    window boundary falls among the first errors), and ESCALATE is 15 with a 1,000-cycle round trip
    and long replay and NAK timers so that replay escalation does not retrain first."""
    env = await start_pair(dut, seed=SEED + 4, max_cycles=60_000)
    for side in (env.a, env.b):
        await side.write(REG_LIMITS, limits(escalate=15, lock_miss=15))
        await side.write(REG_DEGRADE_WINDOW, 16_384)
        await side.write(REG_DEGRADE_THRESHOLD, 16)
        await side.write(REG_ROUND_TRIP, 1000 | 208 << 10 | 304 << 20)
        await side.write(REG_REPLAY_TIMER, 8000 | 4000 << 16)
    await env.traffic(env.a, 10)
    await env.traffic(env.b, 10)
    await env.cycles(400)
    env.ab.kill(1, ("noise",))
    took = await wait_counter(env, env.b, COUNTER_DEGRADES, 1, 15_000, "a degrade at B")
    dut._log.info(f"B degraded a lane {took} cycles after the noise began")
    # lanes outside the new active set go idle and miss their blocks, so the threshold goes back
    # to its default before they can cross it
    for side in (env.a, env.b):
        await side.write(REG_DEGRADE_THRESHOLD, 2048)
    took = await env.wait_up_both(limit=30_000)
    dut._log.info(f"up again {took} cycles later")
    a, b = await check_same_width(env, "after degrade", allowed=(2,))
    if a["tx_map"] != [2, 3]:
        env.fail(f"A transmits on {a['tx_map']} after lane 1 was degraded, expected [2, 3]")
    lanes_a = await env.a.lane_status()
    lanes_b = await env.b.lane_status()
    if lanes_b["degraded"] != 0b0010:
        env.fail(f"B LANE_STATUS.DEGRADED reads {lanes_b['degraded']:#x}, expected 0x2")
    if lanes_a["degraded"]:
        env.fail(f"A LANE_STATUS.DEGRADED reads {lanes_a['degraded']:#x}, expected 0")
    block_errors = [await env.b.read(REG_LANE_BLOCK_ERRORS + 4 * lane) for lane in range(4)]
    dut._log.info(f"B block errors per logical lane {block_errors}")
    if block_errors[1] < 3 or block_errors[2] or block_errors[3]:
        env.fail(f"B block errors {block_errors}: expected at least 3 on lane 1 and none on lanes 2-3")
    await env.traffic(env.a, 4)
    await env.traffic(env.b, 4)
    await env.drain(limit=30_000)
    a_counters = await env.a.counters()
    b_counters = await env.b.counters()
    dut._log.info(f"A counters {a_counters}")
    dut._log.info(f"B counters {b_counters}")
    if b_counters["DEGRADES"] != 1 or a_counters["DEGRADES"]:
        env.fail(f"DEGRADES A {a_counters['DEGRADES']} B {b_counters['DEGRADES']}, expected 0 and 1")
    if "DEGRADE" not in await env.b.irq_causes():
        env.fail("B's DEGRADE interrupt cause is not set")
    final = (await env.b.lane_status())["degraded"]
    if final != 0b0010:
        env.fail(f"B LANE_STATUS.DEGRADED reads {final:#x} at the end, expected 0x2")
    dut._log.info(env.summary())
    env.check()


# Second plan review, case 6


async def drop_after_first_up(env, label, towards_first):
    """Drop lane 0 of one direction for 300 cycles as soon as the first side goes up. Returns the first
    side and whether the other side sent an idle or payload flit (so went up) before the drop ended."""
    first = await first_up_side(env)
    other = first.peer
    other_monitor = env.mon_ab if other is env.a else env.mon_ba
    if towards_first:
        direction = env.ba if first is env.a else env.ab
    else:
        direction = env.ab if first is env.a else env.ba
    direction.kill(0)
    base = up_flits(other_monitor)
    env.dut._log.info(f"{label}: {first.name} up first at cycle {env.cycle}, lane 0 of {direction.name} dropped")
    await env.cycles(300)
    direction.revive(0)
    other_up = up_flits(other_monitor) > base
    took = await env.wait_up_both(limit=30_000)
    env.dut._log.info(f"{label}: {other.name} {'went' if other_up else 'did not go'} up; up again {took} cycles later")
    await env.drain(limit=15_000)
    return first, other_up


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def corners_error_after_first_up(dut):
    """At the first link-up a lane is dropped for 300 cycles just after the first side goes up and before
    the other confirms: first the lane carrying the first side's idle flits, then, after a reset of
    both sides, a lane towards the first side. B leaves reset 500 cycles after A, so that the sides
    do not see each other's ready blocks at once. Messages are offered from the first cycle, and none
    accepted at either port may be lost. When the other side never went up, the first side had the
    only session when both went back to exchange, so it must have ended it."""
    env = Env(dut, mode="pair", seed=SEED + 5)
    await env.traffic(env.a, 3)
    await env.traffic(env.b, 3)
    await env.start(release_a=0, release_b=500, max_cycles=60_000)
    for label, towards_first in (("round 1", False), ("round 2", True)):
        if label == "round 2":
            # the counters restart with the reset
            await env.traffic(env.a, 3)
            await env.traffic(env.b, 3)
            await env.reset_both(stagger=500)
        first, other_up = await drop_after_first_up(env, label, towards_first)
        ends = {side.name: await counter(side, COUNTER_SESSION_ENDS) for side in (env.a, env.b)}
        dut._log.info(f"{label}: session ends {ends}")
        if not other_up and ends[first.name] != 1:
            env.fail(
                f"{label}: {first.name} had the only session when both went back to exchange, "
                f"but counts {ends[first.name]} session ends"
            )
    dut._log.info(env.summary())
    env.check()


# Requirements corner case: an ACK or NAK lost inside a flit that fails the CRC


class LinkControlLoser:
    """Makes B->A flits that carry a NAK or go-back fail their CRC, the first `limit` of them, or every
    one while active."""

    def __init__(self, limit=None):
        self.limit = limit
        self.active = True
        self.hits = []

    def __call__(self, monitor, info):
        parsed = info["parsed"]
        if not self.active or parsed.flit_type not in (TYPE_IDLE, TYPE_PAYLOAD):
            return
        if self.limit is not None and len(self.hits) >= self.limit:
            return
        control = parsed.link_control
        if control.kind in (KIND_NAK, KIND_GOBACK):
            fail_crc(monitor, info)
            self.hits.append((control.kind, control.seq, monitor.cycle))


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def corners_lost_nak(dut):
    """A->B payload flits are lost while the B->A flits carrying the NAKs for them fail their CRC: first
    the first two such flits (repaired by the re-NAK), then every one for 3,000 cycles (repaired by
    A's replay timer). Streams stay intact and A counts each flit that failed its CRC."""
    env = await start_pair(dut, seed=SEED + 6, max_cycles=60_000)
    before = await env.a.counters()

    gap = FlitCorrupter(seq=40)
    loser = LinkControlLoser(limit=2)
    env.mon_ab.policies.append(gap)
    env.mon_ba.policies.append(loser)
    await env.traffic(env.a, 14, sizes=(64, 512))
    await env.traffic(env.b, 6)
    await env.drain(limit=20_000)
    if not gap.hits or len(loser.hits) < 1:
        env.fail(f"phase 1 did not happen: gap {gap.hits}, lost link control {loser.hits}")
    dut._log.info(f"phase 1: lost link control {loser.hits}")
    middle = await env.a.counters()

    target = seq_add(env.mon_ab.next_seq, 20)
    gap2 = FlitCorrupter(seq=target)
    loser2 = LinkControlLoser()
    env.mon_ab.policies.append(gap2)
    env.mon_ba.policies.append(loser2)
    await env.traffic(env.a, 14, sizes=(64, 512))
    await env.traffic(env.b, 6)
    await wait_for(env, lambda: gap2.hits, 10_000, f"payload flit {target}")
    await env.cycles(3000)
    loser2.active = False
    await env.drain(limit=20_000)
    after = await env.a.counters()
    dut._log.info(f"phase 2: {len(loser2.hits)} flits with lost link control, first {loser2.hits[:4]}")
    dut._log.info(f"A counters {after}")
    if not loser2.hits:
        env.fail("phase 2 lost no NAK")
    if "UNCORRECTABLE" not in await env.b.irq_causes():
        env.fail("B's UNCORRECTABLE interrupt cause is not set after two uncorrectable flits")
    if after["REPLAY_TIMEOUTS"] <= middle["REPLAY_TIMEOUTS"]:
        env.fail("every NAK of phase 2 was lost, yet A counted no replay time-out")
    crc_failures = after["CRC_ERRORS"] - before["CRC_ERRORS"]
    if crc_failures != len(loser.hits) + len(loser2.hits):
        injected = len(loser.hits) + len(loser2.hits)
        env.fail(f"A counts {crc_failures} CRC errors for {injected} flits that failed their CRC")
    dut._log.info(env.summary())
    env.check()


class AckLoser:
    """Makes B->A idle and payload flits that carry an ACK fail their CRC, the first `limit` of them
    once armed, or every one while armed."""

    def __init__(self, limit=None):
        self.limit = limit
        self.armed = False
        self.hits = []

    def __call__(self, monitor, info):
        parsed = info["parsed"]
        if not self.armed or parsed.flit_type not in (TYPE_IDLE, TYPE_PAYLOAD):
            return
        if self.limit is not None and len(self.hits) >= self.limit:
            return
        if parsed.link_control.kind == KIND_ACK:
            fail_crc(monitor, info)
            self.hits.append((parsed.link_control.seq, monitor.cycle))


def replay_counts(monitor):
    counts = monitor.counts
    return counts["selective_replays"], counts["goback_replays"], counts["replayed"]


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def corners_lost_ack(dut):
    """B->A flits carrying ACKs fail their CRC while only A sends. First four in a row: the next good ACK
    frees A's flits and nothing is replayed. Then every one for 3,000 cycles: A frees nothing, its replay
    timer sends go-backs from the oldest unacknowledged flit, B drops each replayed flit as a duplicate,
    and no message is lost or repeated."""
    env = await start_pair(dut, seed=SEED + 21, max_cycles=60_000)
    before = (await env.a.counters(), await env.b.counters())
    replays_before = replay_counts(env.mon_ab)

    # phase 1: four ACKs lost in a row
    first = AckLoser(limit=4)
    env.mon_ba.policies.append(first)
    await env.traffic(env.a, 6, sizes=(64, 512))
    # arm once an ACK has freed flits, so that the lost ones carry numbers that would free more
    start = env.mon_ab.acked_early
    await wait_for(env, lambda: env.mon_ab.acked_early != start, 5_000, "an ACK that frees A->B flits")
    first.armed = True
    await wait_for(env, lambda: len(first.hits) == 4, 5_000, "four ACKs lost")
    await env.drain(limit=20_000)
    middle = (await env.a.counters(), await env.b.counters())
    replays_middle = replay_counts(env.mon_ab)
    dut._log.info(f"phase 1: lost ACKs {first.hits}")
    if replays_middle != replays_before:
        env.fail(f"A->B replays (selective, go-back, flits) went from {replays_before} to {replays_middle}")
    for name in ("REPLAYS_SELECTIVE", "REPLAYS_GOBACK", "REPLAY_TIMEOUTS"):
        if middle[0][name] != before[0][name]:
            env.fail(f"A's {name} moved from {before[0][name]} to {middle[0][name]} for four lost ACKs")
    crc_errors = middle[0]["CRC_ERRORS"] - before[0]["CRC_ERRORS"]
    if crc_errors != len(first.hits):
        env.fail(f"A counts {crc_errors} CRC errors for {len(first.hits)} lost ACKs")

    # phase 2: every ACK lost for 3,000 cycles
    second = AckLoser()
    env.mon_ba.policies.append(second)
    second.armed = True
    await env.traffic(env.a, 20, sizes=(256, 512))
    await env.cycles(3000)
    second.armed = False
    await env.drain(limit=30_000)
    after = (await env.a.counters(), await env.b.counters())
    selective, gobacks, replayed = (now - then for now, then in zip(replay_counts(env.mon_ab), replays_middle))
    timeouts = after[0]["REPLAY_TIMEOUTS"] - middle[0]["REPLAY_TIMEOUTS"]
    duplicates = after[1]["DUPLICATES"] - middle[1]["DUPLICATES"]
    dut._log.info(
        f"phase 2: {len(second.hits)} lost ACKs, A->B go-backs {gobacks} ({replayed} flits), selective {selective}, "
        f"A REPLAY_TIMEOUTS {timeouts}, B DUPLICATES {duplicates}, "
        f"max outstanding {env.mon_ab.counts['max_outstanding']}"
    )
    if not second.hits:
        env.fail("phase 2 lost no ACK")
    if selective:
        env.fail(f"{selective} selective replays A->B, though B never sent a NAK")
    if not timeouts or gobacks != timeouts:
        env.fail(f"A counts {timeouts} replay time-outs, and the lanes show {gobacks} go-back replays")
    if duplicates != replayed:
        env.fail(f"B counts {duplicates} duplicates for {replayed} replayed flits it had already received")
    crc_errors = after[0]["CRC_ERRORS"] - middle[0]["CRC_ERRORS"]
    if crc_errors != len(second.hits):
        env.fail(f"A counts {crc_errors} CRC errors for {len(second.hits)} lost ACKs")
    for side, start, end in zip((env.a, env.b), before, after):
        for name in ("ESCALATIONS", "RETRAINS", "SESSION_ENDS"):
            if end[name] != start[name]:
                env.fail(f"{side.name} counts {end[name] - start[name]} {name} for lost ACKs")
    dut._log.info(env.summary())
    env.check()


class NakLoser:
    """Makes the first B->A flit that carries a selective NAK of `seq` fail its CRC."""

    def __init__(self, seq):
        self.seq = seq
        self.hits = []

    def __call__(self, monitor, info):
        parsed = info["parsed"]
        if self.hits or parsed.flit_type not in (TYPE_IDLE, TYPE_PAYLOAD):
            return
        control = parsed.link_control
        if control.kind == KIND_NAK and control.seq == self.seq:
            fail_crc(monitor, info)
            self.hits.append(monitor.cycle)


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def corners_lost_nak_under_load(dut):
    """A->B flit 500 is lost at x4 with every class busy both ways, and so is the B->A flit that
    carries its NAK. Nothing NAKs 500 again before the NAK retry timer, so either B's hold buffer
    overflows first and B sends a go-back NAK for 500, or the timer NAKs 500 again. Either way 500
    is replayed, no number gets two go-back NAKs, nothing retrains and the streams stay intact. The
    release latency of 500 and the idle flits sent inside go-backs are reported."""
    from test_top import Feeder, GobackOrder, log_payloads, pair_up, write_result

    seq = 500
    env = await pair_up(dut, max_cycles=600_000)
    _, probe = env.watch_hold()
    corrupter = FlitCorrupter(seq=seq)
    order = GobackOrder()
    loser = NakLoser(seq)
    env.mon_ab.policies += [corrupter, order]
    env.mon_ba.policies.append(loser)
    sent = log_payloads(env.mon_ab)
    stalled = []
    env.mon_ab.policies.append(
        lambda m, info: stalled.append(m.cycle)
        if info["parsed"].flit_type == TYPE_IDLE and m.goback_next is not None
        else None
    )
    control = []
    env.mon_ba.policies.append(
        lambda m, info: control.append((info["parsed"].link_control.kind, info["parsed"].link_control.seq, m.cycle))
        if info["parsed"].flit_type in (TYPE_IDLE, TYPE_PAYLOAD)
        and info["parsed"].link_control.kind in (KIND_NAK, KIND_GOBACK)
        else None
    )
    before = (await env.a.counters(), await env.b.counters())
    feeder = Feeder(env, 256)
    while env.mon_ab.counts["new_payload"] < seq + 200 and not env.failures and env.cycle < 500_000:
        await env.cycles(1000)
    feeder.running = False
    await env.drain(limit=100_000)
    after = (await env.a.counters(), await env.b.counters())
    moved = [{name: end[name] - start[name] for name in end} for start, end in zip(before, after)]

    naks = [(number, cycle) for kind, number, cycle in control if kind == KIND_NAK and number == seq]
    gobacks = [number for kind, number, _ in control if kind == KIND_GOBACK]
    latencies = [latency for number, latency in probe.latencies if number == seq]
    dut._log.info(f"B->A NAKs of {seq} at {naks}, NAK lost at {loser.hits}, go-back NAKs {gobacks}")
    dut._log.info(
        f"B HOLD_OVERFLOWS {moved[1]['HOLD_OVERFLOWS']}, GOBACKS_SENT {moved[1]['GOBACKS_SENT']}, "
        f"NAKS_SENT {moved[1]['NAKS_SENT']}; A REPLAYS_SELECTIVE {moved[0]['REPLAYS_SELECTIVE']}, "
        f"REPLAYS_GOBACK {moved[0]['REPLAYS_GOBACK']}, IGNORED {moved[0]['IGNORED']}; "
        f"release latency of {seq}: {latencies} cycles from the lost copy's last word at B; "
        f"{len(stalled)} idle flits A->B while a go-back had flits left, at {stalled}"
    )
    write_result(
        "lost_nak_under_load",
        f"release latency of {seq} {latencies}, go-backs {gobacks}, {len(stalled)} idle flits inside go-backs",
    )
    if len(corrupter.hits) != 1:
        env.fail(f"flit {seq} corrupted {len(corrupter.hits)} times, expected once")
    if not loser.hits:
        env.fail(f"no B->A flit carried a NAK of {seq}, so none was lost")
    if sent.count(seq) < 2:
        env.fail(f"flit {seq} sent {sent.count(seq)} times after its loss, expected a replay")
    repeated = sorted({number for number in gobacks if gobacks.count(number) > 1})
    if repeated:
        env.fail(f"go-back NAKs sent more than once for E = {repeated}")
    # A later go-back NAK for a new E is allowed: an idle flit sent in a go-back's gap announces N,
    # and whether N - R > 32 at B then depends on release timing that the specification leaves open
    if gobacks and gobacks[0] != seq:
        env.fail(f"go-back NAKs {gobacks}, expected the first for {seq}")
    if not gobacks and len(naks) < 2:
        env.fail(f"neither a go-back NAK nor a second NAK of {seq} after the first was lost")
    if bool(gobacks) != bool(moved[1]["HOLD_OVERFLOWS"]):
        env.fail(f"B sent go-back NAKs {gobacks} with {moved[1]['HOLD_OVERFLOWS']} hold overflows")
    if order.violations:
        env.fail(order.violations[0])
    if len(latencies) != 1:
        env.fail(f"the replay of {seq} was seen leaving B's hold buffer {len(latencies)} times, expected once")
    for side, counts in zip((env.a, env.b), moved):
        for name in ("RETRAINS", "ESCALATIONS", "SESSION_ENDS", "PROTOCOL_ERRORS"):
            if counts[name]:
                env.fail(f"{side.name} counts {counts[name]} {name} for one lost flit and one lost NAK")
    dut._log.info(env.summary())
    env.check()


# Protocol model counterexamples


class TailCorrupter:
    """Once armed, corrupts the last two payload flits before the first idle flit, and `idles` idle
    flits from there. The payload flits have gone past the monitor but are still on the channel."""

    def __init__(self, idles=6):
        self.armed = False
        self.recent = deque(maxlen=2)
        self.idles = idles
        self.hit_payloads = []
        self.hit_idles = 0
        self.done = False

    def __call__(self, monitor, info):
        parsed = info["parsed"]
        if not self.armed or self.done:
            return
        if parsed.flit_type == TYPE_PAYLOAD:
            self.recent.append(info)
            self.hit_idles = 0
            return
        if parsed.flit_type != TYPE_IDLE or len(self.recent) < 2:
            return
        if not self.hit_payloads:
            for earlier in self.recent:
                if earlier["cycles"][0] < monitor.cycle - 39:
                    return
            for earlier in self.recent:
                corrupt_codeword(monitor, earlier)
                self.hit_payloads.append(earlier["parsed"].seq)
        corrupt_codeword(monitor, info)
        self.hit_idles += 1
        if self.hit_idles == self.idles:
            self.done = True


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def corners_cex1_out_of_window_nak(dut):
    """Counterexample 1: the last two payload flits of a burst across the sequence wrap are lost and the
    idle flits after them are corrupted, so B's bad-flit rule NAKs numbers at or past A's N. A ignores
    and counts them (IGNORED), counts no protocol error, does not retrain, and the streams are intact.
    The model's lost flit is a corrupted one here, since the channel delivers every word."""
    env = await start_pair(dut, seed=SEED + 71, max_cycles=60_000)
    await env.traffic(env.a, 110, sizes=(480, 512))
    await env.drain(limit=20_000)
    start = env.mon_ab.next_seq
    tail = TailCorrupter()
    env.mon_ab.policies.append(tail)
    naks = []
    env.mon_ba.policies.append(
        lambda monitor, info: naks.append(info["parsed"].link_control.seq)
        if info["parsed"].link_control.kind == KIND_NAK and info["parsed"].flit_type in (TYPE_IDLE, TYPE_PAYLOAD)
        else None
    )
    # about enough 496-byte messages on four classes to end the burst just past the wrap
    flits = seq_diff(1, start)
    per_class = max(1, (flits * 232 + 4 * 496 - 1) // (4 * 496))
    tail.armed = True
    await env.traffic(env.a, per_class, sizes=(496,))
    await env.drain(limit=20_000)
    await env.cycles(1500)
    end = env.mon_ab.next_seq
    beyond = [seq for seq in naks if at_or_after(seq, end) and seq_diff(seq, end) < 64]
    a = await env.a.counters()
    b = await env.b.counters()
    dut._log.info(
        f"burst {start}..{end - 1}, corrupted payloads {tail.hit_payloads} and {tail.hit_idles} idles, "
        f"NAKs at or past N={end}: {beyond}; A IGNORED {a['IGNORED']} PROTOCOL_ERRORS {a['PROTOCOL_ERRORS']}"
    )
    if len(tail.hit_payloads) != 2 or not beyond:
        env.fail(f"scenario not reached: corrupted {tail.hit_payloads}, NAKs past N {beyond}")
    if a["IGNORED"] < len(beyond):
        env.fail(f"A ignored {a['IGNORED']} ACKs and NAKs, but {len(beyond)} NAKs at or past N reached it")
    for name in ("PROTOCOL_ERRORS", "RETRAINS", "ESCALATIONS"):
        if a[name] or b[name]:
            env.fail(f"{name}: A {a[name]} B {b[name]}, expected 0")
    env.check()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def corners_cex2_stale_check_block(dut):
    """Counterexample 2 (approximation): at the first link-up the first side up loses a receive lane and
    retrains while its idle flits take the other side up. Once both are up and confirmed the other side
    retrains (CTRL.RETRAIN) under traffic. That retrain must end no session, and no message is lost.
    The channel cannot hold an old check block back, so whether a stale block is ever read is left to
    the timing of the design."""
    env = Env(dut, mode="pair", seed=SEED + 72)
    await env.traffic(env.a, 3)
    await env.traffic(env.b, 3)
    await env.start(max_cycles=60_000)
    first = await first_up_side(env)
    other = first.peer
    towards_first = env.ba if first is env.a else env.ab
    towards_first.kill(0)
    await env.cycles(300)
    towards_first.revive(0)
    await env.wait_up_both(limit=30_000)
    await env.drain(limit=15_000)
    ends = [await counter(side, COUNTER_SESSION_ENDS) for side in (env.a, env.b)]
    dut._log.info(f"{first.name} was up first; session ends so far A {ends[0]} B {ends[1]}")
    await env.traffic(env.a, 6)
    await env.traffic(env.b, 6)
    await env.cycles(300)
    await other.write(REG_CTRL, CTRL_RETRAIN)
    await env.cycles(600)
    took = await env.wait_up_both(limit=30_000)
    dut._log.info(f"{other.name} retrained; up again after {took} cycles")
    await env.drain(limit=20_000)
    after = [await counter(side, COUNTER_SESSION_ENDS) for side in (env.a, env.b)]
    if after != ends:
        env.fail(f"session ends went from {ends} to {after} over a retrain of a confirmed link")
    retrains = (await other.counters())["RETRAINS"]
    if not retrains:
        env.fail(f"{other.name} counts no retrain after CTRL.RETRAIN")
    dut._log.info(env.summary())
    env.check()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def corners_cex3_stale_payload_after_reset(dut):
    """Counterexample 3 (approximation): B is reset for one cycle while A's payload flits are on the
    channel. B must lock and train before it takes any flit, so it never goes up on a payload of the
    old session. A ends its session, and every message of the new session is delivered once."""
    env = await start_pair(dut, seed=SEED + 73, max_cycles=60_000)
    env.a.gaps_allowed = env.b.gaps_allowed = 1
    seen = []
    env.mon_ab.policies.append(
        lambda monitor, info: seen.append(info["parsed"].seq) if info["parsed"].flit_type == TYPE_PAYLOAD else None
    )
    await env.traffic(env.a, 16)
    await env.traffic(env.b, 6)
    # reset in the cycle that the 30th payload flit's last word leaves A
    await wait_for(env, lambda: len(seen) >= 30, 5_000, "30 A->B payload flits")
    await env.reset(env.b, cycles=1)
    after_reset_b = marks(env.b)
    await env.traffic(env.b, 2)
    took = await env.wait_up_both(limit=35_000)
    dut._log.info(f"up again {took} cycles after B's reset (payload {seen[-1]} was in flight)")
    new_session_a = marks(env.a)
    await env.traffic(env.a, 3)
    await env.traffic(env.b, 3)
    await env.drain(limit=30_000)
    a = await env.a.counters()
    b = await env.b.counters()
    if a["SESSION_ENDS"] != 1 or b["SESSION_ENDS"]:
        env.fail(f"session ends A {a['SESSION_ENDS']} B {b['SESSION_ENDS']}, expected 1 and 0")
    if a["PROTOCOL_ERRORS"] or b["PROTOCOL_ERRORS"]:
        env.fail(f"protocol errors A {a['PROTOCOL_ERRORS']} B {b['PROTOCOL_ERRORS']}")
    env.check_tail_delivered(env.b, after_reset_b, "after B's reset ended")
    env.check_tail_delivered(env.a, new_session_a, "in the new session")
    message_lost_check(env, env.a, a, "at its session end")
    dut._log.info(env.summary())
    env.check()


class GobackBeforeAck:
    """For an A->B payload flit sent with nothing else outstanding, rewrites the B->A flit just before the
    one that first ACKs it into a go-back NAK for it, so the go-back reaches A one flit time before
    the ACK that frees the flit."""

    def __init__(self, limit):
        self.limit = limit
        self.target = None
        self.previous = None
        self.forged = []
        self.sent = {}
        self.ack_words = {}
        self.replay_words = {}

    def transmit(self, monitor, info):
        parsed = info["parsed"]
        if parsed.flit_type != TYPE_PAYLOAD:
            return
        self.sent[parsed.seq] = self.sent.get(parsed.seq, 0) + 1
        if parsed.seq != monitor.next_seq:
            self.replay_words.setdefault(parsed.seq, info["cycles"][0])
        isolated = parsed.seq == monitor.next_seq and monitor.acked_early == monitor.next_seq
        if isolated and len(self.forged) < self.limit:
            self.target = parsed.seq

    def receive(self, monitor, info):
        parsed = info["parsed"]
        if parsed.flit_type not in (TYPE_IDLE, TYPE_PAYLOAD):
            self.previous = None
            return
        control = parsed.link_control
        if self.target is not None and control.kind == KIND_ACK and control.seq == self.target:
            previous = self.previous
            if previous is not None and previous["cycles"][0] >= monitor.cycle - 39:
                old = previous["parsed"].link_control
                if old.kind == KIND_ACK and old.seq == seq_add(self.target, -1):
                    forge_link_control(monitor, previous, KIND_GOBACK, self.target)
                    self.forged.append(self.target)
                    self.ack_words[self.target] = info["cycles"][-1]
            self.target = None
        self.previous = info


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def corners_cex4_goback_overtaken_by_ack(dut):
    """Counterexample 4: with one flit outstanding, a go-back NAK for it reaches A and the ACK that frees
    it follows one flit time later. A must end the go-back, replay the flit at most once, never start
    that replay after the ACK was applied, and end with an empty retry buffer. The go-back is written
    into a B->A flit on the channel, since B's receiver would not send it."""
    env = await start_pair(dut, seed=SEED + 74, max_cycles=40_000)
    forger = GobackBeforeAck(limit=4)
    env.mon_ab.policies.append(forger.transmit)
    env.mon_ba.policies.append(forger.receive)
    for _ in range(8):
        env.send(env.a, 0, env.message(env.rng, 64))
        await env.cycles(500)
    await env.drain(limit=10_000)
    occupancy = await env.a.read(REG_OCCUPANCY)
    a = await env.a.counters()
    b = await env.b.counters()
    dut._log.info(f"forged go-backs for {forger.forged}; transmissions {forger.sent}; B DUPLICATES {b['DUPLICATES']}")
    if len(forger.forged) < 3:
        env.fail(f"only {len(forger.forged)} go-backs placed ahead of their ACK")
    for seq in forger.forged:
        if forger.sent.get(seq, 0) > 2:
            env.fail(f"flit {seq} sent {forger.sent[seq]} times after one go-back overtaken by its ACK")
        # A replay chosen after the ACK was applied would leave A later than the ACK's last lane word
        # plus the channel, the 10-cycle receive budget, one cycle of registered choice and the 6-cycle
        # transmit budget
        if seq in forger.replay_words:
            late = forger.replay_words[seq] - (forger.ack_words[seq] + LANE_LATENCY)
            dut._log.info(f"replay of {seq} leaves A {late} cycles after its ACK reached A")
            if late > 10 + 1 + 6:
                env.fail(f"replay of {seq} starts {late} cycles after the ACK that freed it reached A")
    if occupancy & 0x7F:
        env.fail(f"A's OCCUPANCY shows {occupancy & 0x7F} retry flits outstanding at the end")
    for name in ("PROTOCOL_ERRORS", "RETRAINS"):
        if a[name] or b[name]:
            env.fail(f"{name}: A {a[name]} B {b[name]}, expected 0")
    env.check()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def corners_cex5_reset_side_joins_old_session(dut):
    """Counterexample 5: A retrains under traffic (CTRL.RETRAIN) and B is reset right after it sends its
    first exchange block. B, with no session, must wait in exchange until A shows none. A ends its
    session and counts it, both come back up, and the new session delivers every message once."""
    env = await start_pair(dut, seed=SEED + 75, max_cycles=60_000)
    env.a.gaps_allowed = env.b.gaps_allowed = 1
    await env.traffic(env.a, 8)
    await env.traffic(env.b, 8)
    await env.cycles(600)
    await env.a.write(REG_CTRL, CTRL_RETRAIN)
    await wait_state(env, env.b, lambda state: state != STATE_UP, 5_000, "B leaving up")
    await wait_for(env, lambda: env.mon_ba.state == STATE_EXCHANGE, 15_000, "an exchange block from B")
    await env.reset(env.b, cycles=4)
    after_reset_b = marks(env.b)
    took = await env.wait_up_both(limit=35_000)
    dut._log.info(f"up again {took} cycles after B's reset")
    new_session_a = marks(env.a)
    await env.traffic(env.a, 3)
    await env.traffic(env.b, 3)
    await env.drain(limit=30_000)
    a = await env.a.counters()
    b = await env.b.counters()
    dut._log.info(f"A counters {a}")
    if a["SESSION_ENDS"] != 1 or b["SESSION_ENDS"]:
        env.fail(f"session ends A {a['SESSION_ENDS']} B {b['SESSION_ENDS']}, expected 1 and 0")
    if "FAR_RESET" not in await env.a.irq_causes():
        env.fail("A's FAR_RESET interrupt cause is not set after B's reset")
    if a["PROTOCOL_ERRORS"] or b["PROTOCOL_ERRORS"]:
        env.fail(f"protocol errors A {a['PROTOCOL_ERRORS']} B {b['PROTOCOL_ERRORS']}")
    env.check_tail_delivered(env.b, after_reset_b, "after B's reset ended")
    env.check_tail_delivered(env.a, new_session_a, "in the new session")
    message_lost_check(env, env.a, a, "at its session end")
    dut._log.info(env.summary())
    env.check()


class AckHold:
    """Holds A's window open: B->A ACKs are rewritten to repeat the first one until 64 flits are
    outstanding, then one flit is rewritten into a selective NAK of the oldest, and the next flit
    carries B's true ACK, which frees all 64 while that replay is read."""

    def __init__(self, transmit_monitor):
        self.transmit_monitor = transmit_monitor
        self.armed = False
        self.held = None
        self.nak = None
        self.forged = 0

    def __call__(self, monitor, info):
        parsed = info["parsed"]
        if not self.armed or self.nak is not None or parsed.flit_type not in (TYPE_IDLE, TYPE_PAYLOAD):
            return
        control = parsed.link_control
        if self.held is None:
            if control.kind == KIND_ACK:
                self.held = control.seq
            return
        outstanding = seq_diff(self.transmit_monitor.next_seq, seq_add(self.held, 1))
        if outstanding >= 64:
            self.nak = seq_add(self.held, 1)
            forge_link_control(monitor, info, KIND_NAK, self.nak)
            return
        if control.kind == KIND_ACK and control.seq != self.held:
            forge_link_control(monitor, info, KIND_ACK, self.held)
            self.forged += 1


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def corners_cex6_slot_rewritten_during_replay(dut):
    """Counterexample 6: A's window is filled to 64 by holding back B's ACKs on the channel, a selective
    NAK of the oldest flit follows, and the next flit's ACK frees all 64, so new flit N+64 takes the
    retry slot that the replay is reading. The replay must match the original and the new flit must
    carry its own messages. The replay timer is raised on A so that the held ACKs do not end in a
    replay time-out."""
    env = await start_pair(dut, seed=SEED + 76, max_cycles=40_000)
    await env.a.write(REG_REPLAY_TIMER, 4096 | 512 << 16)
    hold = AckHold(env.mon_ab)
    env.mon_ba.policies.append(hold)
    await env.traffic(env.a, 30, sizes=(480, 512))
    await env.cycles(200)
    hold.armed = True
    await wait_for(env, lambda: hold.nak is not None, 10_000, "a full retry window")
    slot_flit = seq_add(hold.nak, 64)
    replays = []
    env.mon_ab.policies.append(
        lambda monitor, info: replays.append((info["parsed"].seq, monitor.cycle))
        if info["parsed"].flit_type == TYPE_PAYLOAD and info["parsed"].seq in (hold.nak, slot_flit)
        else None
    )
    await env.drain(limit=20_000)
    # The last flits' ACK can still be on its way back when the messages are delivered
    for _ in range(ACK_SETTLE_READS):
        occupancy = await env.a.read(REG_OCCUPANCY)
        if not occupancy & 0x7F:
            break
        await env.cycles(64)
    a = await env.a.counters()
    dut._log.info(
        f"held ACK {hold.held} over {hold.forged} flits, NAKed {hold.nak}, flits {hold.nak} and {slot_flit} on the "
        f"wire at {replays}; max outstanding {env.mon_ab.counts['max_outstanding']}"
    )
    if env.mon_ab.counts["max_outstanding"] != 64:
        env.fail(f"the window reached {env.mon_ab.counts['max_outstanding']} flits, expected 64")
    if occupancy & 0x7F:
        env.fail(f"A's OCCUPANCY shows {occupancy & 0x7F} retry flits outstanding at the end")
    if a["PROTOCOL_ERRORS"] or a["RETRAINS"]:
        env.fail(f"A counts protocol errors {a['PROTOCOL_ERRORS']} retrains {a['RETRAINS']}")
    dut._log.info(env.summary())
    env.check()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def corners_cex7_lost_exchange_block(dut):
    """Counterexample 7: A escalates (ESCALATE set to 3, one flit corrupted four times) and both sides
    retrain. Every block B sends in exchange is broken on the channel, so A sees only B's check blocks.
    The link must come back up, with no session ended and nothing lost. TRAIN_TIMEOUT is 8,192 on both
    sides to keep the run short, in case A has to wait for it."""
    env = await start_pair(dut, seed=SEED + 77, max_cycles=60_000)
    for side in (env.a, env.b):
        await side.write(REG_TRAIN_TIMEOUT, 8192)
    await env.a.write(REG_LIMITS, limits(escalate=3))
    corrupter = FlitCorrupter(seq=30, times=4)
    env.mon_ab.policies.append(corrupter)
    await env.traffic(env.a, 12, sizes=(64, 512))
    await env.traffic(env.b, 4)
    await wait_state(env, env.a, lambda state: state != STATE_UP, 15_000, "A leaving up")
    for lane in range(4):
        env.ba.corrupt_blocks(lane, when=lambda block: block.state == STATE_EXCHANGE)
    took = await env.wait_up_both(limit=35_000)
    for lane in range(4):
        env.ba.heal_blocks(lane)
    dut._log.info(f"up again {took} cycles after A left up; {env.ba.blocks_corrupted} exchange blocks of B broken")
    await env.drain(limit=20_000)
    a = await env.a.counters()
    b = await env.b.counters()
    dut._log.info(f"A counters {a}")
    if not env.ba.blocks_corrupted:
        env.fail("no exchange block of B was broken")
    if not a["ESCALATIONS"]:
        env.fail("A did not escalate")
    causes = await env.a.irq_causes()
    if not {"ESCALATION", "RETRAIN", "LINK_DOWN", "LINK_UP"} <= causes:
        env.fail(f"A's interrupt causes after an escalation are {sorted(causes)}")
    if a["SESSION_ENDS"] or b["SESSION_ENDS"]:
        env.fail(f"session ends A {a['SESSION_ENDS']} B {b['SESSION_ENDS']} over a retrain")
    dut._log.info(env.summary())
    env.check()


# Requirements corner case: far-end reset under traffic at x2, and a restart


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def corners_far_reset_x2(dut):
    """With A->B lane 3 dead the link runs at x2. B is reset under traffic: A ends its session and
    counts it, both come back up at x2, and every message of the new session is delivered once."""

    def setup(env):
        env.ab.kill(3)

    env = await start_pair(dut, seed=SEED + 8, max_cycles=60_000, setup=setup)
    await check_same_width(env, "before the reset", allowed=(2,))
    env.a.gaps_allowed = env.b.gaps_allowed = 1
    await env.traffic(env.a, 10)
    await env.traffic(env.b, 10)
    await env.cycles(1000)
    await env.reset(env.b, cycles=8)
    after_reset_b = marks(env.b)
    took = await env.wait_up_both(limit=35_000)
    dut._log.info(f"up again {took} cycles after B's reset")
    new_session_a = marks(env.a)
    await check_same_width(env, "after the reset", allowed=(2,))
    await env.traffic(env.a, 3)
    await env.traffic(env.b, 3)
    await env.drain(limit=30_000)
    a = await env.a.counters()
    b = await env.b.counters()
    if a["SESSION_ENDS"] != 1 or b["SESSION_ENDS"]:
        env.fail(f"session ends A {a['SESSION_ENDS']} B {b['SESSION_ENDS']}, expected 1 and 0")
    if "FAR_RESET" not in await env.a.irq_causes():
        env.fail("A's FAR_RESET interrupt cause is not set after B's reset")
    env.check_tail_delivered(env.b, after_reset_b, "after B's reset ended")
    env.check_tail_delivered(env.a, new_session_a, "in the new session")
    message_lost_check(env, env.a, a, "at its session end")
    dut._log.info(env.summary())
    env.check()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def corners_idle_lanes_lose_detect(dut):
    """The PHY drops signal detect as soon as the far transmitter idles a lane, and the two receive
    masks differ in width. With A->B lane 3 dead the link must come up at x2, then at x1 once lane 1
    dies too, and again at x1 after both sides are reset with B released half a block period late."""

    def setup(env):
        env.ab.idle_drops_detect = True
        env.ba.idle_drops_detect = True
        env.ab.kill(3)

    env = await start_pair(dut, seed=SEED + 9, max_cycles=120_000, setup=setup)
    await check_same_width(env, "B receiving lanes 0-2", allowed=(2,))
    await env.traffic(env.a, 4)
    await env.traffic(env.b, 4)
    await env.drain(limit=15_000)

    env.ab.kill(1)
    took = await env.wait_up_both(limit=30_000)
    dut._log.info(f"up {took} cycles after A->B lane 1 died")
    await check_same_width(env, "B receiving lanes 0 and 2", allowed=(1,))
    await env.traffic(env.a, 4)
    await env.traffic(env.b, 4)
    await env.drain(limit=15_000)

    await env.reset_both(stagger=512)
    took = await env.wait_up_both(limit=30_000)
    dut._log.info(f"up {took} cycles after the staggered reset")
    await check_same_width(env, "after the staggered reset", allowed=(1,))
    await env.traffic(env.a, 4)
    await env.traffic(env.b, 4)
    await env.drain(limit=15_000)
    dut._log.info(env.summary())
    env.check()


async def watch_class_message(env, side, msg_class, message, limit=40_000):
    """Watch a message offered on `msg_class` in the first cycle after reset until its handshake."""
    dut = env.dut
    stream = side.sources[msg_class].bus
    for cycle in range(limit):
        await ReadOnly()
        ready = int(stream.tready.value)
        if cycle < RESET_DELAY and ready:
            env.fail(f"s_axis{msg_class}_tready high in cycle {cycle} after reset, before the block left reset")
        if ready and int(stream.tvalid.value):
            side.sent[msg_class].append(message)
            return cycle
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
    env.fail(f"class {msg_class} message offered in the first cycle after reset not taken in {limit} cycles")
    return None


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def corners_first_cycle_every_port(dut):
    """A is reset for eight cycles while B keeps sending. In the first cycle after A's rst_n rises a
    one-beat message is offered on every class and an APB write of TRAIN_TIMEOUT begins. Every port
    stays closed for two cycles, the write then completes once and keeps its value, no output of A
    offers data before the block leaves reset, and each message is taken once and delivered once."""
    env = await start_pair(dut, seed=SEED + 22, max_cycles=60_000)
    env.a.gaps_allowed = env.b.gaps_allowed = 1
    side = env.a
    await env.traffic(env.a, 4)
    await env.traffic(env.b, 16)
    for source in side.sources:
        await source.wait()
    messages = [env.message(env.rng, 32) for _ in range(4)]
    if all(source.idle() for source in env.b.sources):
        env.fail("B's sources are idle at A's reset, so the reset is not under traffic")

    await FallingEdge(dut.clk)
    side.rst_n.value = 0
    env.in_reset[side.name] = True
    await env.cycles(8)
    await FallingEdge(dut.clk)
    side.rst_n.value = 1
    env.in_reset[side.name] = False

    # every input offered in the first cycle after reset
    watchers = []
    for msg_class, message in enumerate(messages):
        stream = side.sources[msg_class].bus
        stream.tdata.value = int.from_bytes(message, "little")
        stream.tkeep.value = (1 << len(message)) - 1
        stream.tlast.value = 1
        stream.tvalid.value = 1
        side.queued[msg_class] += 1
        watchers.append(cocotb.start_soon(watch_class_message(env, side, msg_class, message)))
    apb = side.apb.bus
    apb.psel.value = 1
    apb.penable.value = 0
    apb.pwrite.value = 1
    apb.paddr.value = REG_TRAIN_TIMEOUT
    apb.pwdata.value = TRAIN_TIMEOUT_CHANGED
    apb.pstrb.value = 0xF

    written_at = None
    for cycle in range(RESET_DELAY + 4):
        await ReadOnly()
        if cycle < RESET_DELAY:
            offered = [index for index in range(4) if int(getattr(dut, f"a_m_axis{index}_tvalid").value)]
            if offered:
                env.fail(f"m_axis{offered} of A valid in cycle {cycle} after reset")
        if cycle > 0 and int(apb.pready.value):
            written_at = cycle
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        if written_at is not None:
            break
        apb.penable.value = 1
    apb.psel.value = 0
    apb.penable.value = 0
    apb.pwrite.value = 0
    dut._log.info(f"write offered in the first cycle after reset done in cycle {written_at}")
    if written_at is None or written_at < RESET_DELAY:
        env.fail(f"APB write offered in the first cycle after reset completed in cycle {written_at}")
    timeout = await side.read(REG_TRAIN_TIMEOUT)
    if timeout != TRAIN_TIMEOUT_CHANGED:
        env.fail(f"TRAIN_TIMEOUT reads {timeout:#x} after the write, expected {TRAIN_TIMEOUT_CHANGED:#x}")

    taken = [await watcher for watcher in watchers]
    dut._log.info(f"messages offered in the first cycle after reset taken in cycles {taken}")
    await env.wait_up_both(limit=35_000)
    await env.traffic(env.a, 2)
    await env.traffic(env.b, 2)
    await env.drain(limit=30_000)
    for msg_class, message in enumerate(messages):
        copies = env.b.delivered[msg_class].count(message)
        if copies != 1:
            env.fail(f"class {msg_class} message offered in the first cycle after reset delivered {copies} times")
    dut._log.info(env.summary())
    env.check()


async def restart_with_first_cycle_access(env, side, message):
    """Write CTRL.RESTART, offer `message` on class 3 in the cycle of the pulse and read CTRL right after the write."""
    dut = env.dut
    apb = side.apb.bus
    source = side.sources[3]
    tvalid = getattr(dut, f"{side.prefix}s_axis3_tvalid")
    if not source.idle():
        raise TestFailure("class 3 source busy before the restart")
    await FallingEdge(dut.clk)
    apb.psel.value = 1
    apb.penable.value = 0
    apb.pwrite.value = 1
    apb.paddr.value = REG_CTRL
    apb.pwdata.value = CTRL_RESTART
    apb.pstrb.value = 0xF
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    apb.penable.value = 1
    # The write lands at the end of its first access cycle, and the source takes the message at that
    # edge, so it is offered in the cycle of the RESTART pulse, the last cycle of the write.
    env.send(side, 3, message)
    await ReadOnly()
    write_waited = not int(apb.pready.value)
    await FallingEdge(dut.clk)
    await ReadOnly()
    offered = int(tvalid.value)
    write_ready = int(apb.pready.value)
    await FallingEdge(dut.clk)
    apb.penable.value = 0
    apb.pwrite.value = 0
    apb.pstrb.value = 0
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    apb.penable.value = 1
    await ReadOnly()
    read_waited = not int(apb.pready.value)
    await FallingEdge(dut.clk)
    await ReadOnly()
    read_ready = int(apb.pready.value)
    data = apb.prdata.value.to_unsigned()
    await FallingEdge(dut.clk)
    apb.psel.value = 0
    apb.penable.value = 0
    if not (write_waited and read_waited):
        env.fail("APB access around CTRL.RESTART without its wait state")
    if not write_ready:
        env.fail("CTRL.RESTART write without pready")
    if not offered:
        env.fail("class 3 message not offered in the cycle of the RESTART pulse")
    if not read_ready:
        env.fail("APB read started in the first cycle after the restart without pready")
    elif data != CTRL_RUN:
        env.fail(f"CTRL read in the first cycle after the restart returns {data:#x}, expected {CTRL_RUN:#x}")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def corners_restart_first_cycle(dut):
    """CTRL.RESTART on A under traffic, with a class 3 message offered in the cycle of the pulse and an APB
    read of CTRL in the first cycle after the write. The read returns CTRL with RESTART clear, A keeps its counters, both sides
    end their sessions (B as a far-end reset), and the message is delivered once, or is discarded and
    counted if A took it before its session ended."""
    env = await start_pair(dut, seed=SEED + 9, max_cycles=60_000)
    env.a.gaps_allowed = env.b.gaps_allowed = 1
    await env.traffic(env.a, 10, classes=(0, 1, 2))
    await env.traffic(env.b, 10)
    await env.cycles(800)
    before = await env.a.counters()
    special = env.message(env.rng, 96)
    dut._log.info(f"CTRL.RESTART setup phase at cycle {env.cycle + 1}, time {(env.cycle + 1) * 12.5:.0f} ns")
    await restart_with_first_cycle_access(env, env.a, special)
    took = await env.wait_up_both(limit=35_000)
    dut._log.info(f"up again {took} cycles after the restart")
    new_session = (marks(env.a), marks(env.b))
    await env.traffic(env.a, 3)
    await env.traffic(env.b, 3)
    await env.drain(limit=30_000)
    a = await env.a.counters()
    b = await env.b.counters()
    dut._log.info(f"A counters before {before}")
    dut._log.info(f"A counters after {a}")
    if a["SESSION_ENDS"] != before["SESSION_ENDS"] + 1:
        env.fail(f"A's session ends went from {before['SESSION_ENDS']} to {a['SESSION_ENDS']} over CTRL.RESTART")
    if a["FLITS_SENT"] < before["FLITS_SENT"]:
        env.fail("A's counters were cleared by CTRL.RESTART")
    if b["SESSION_ENDS"] != 1:
        env.fail(f"B counts {b['SESSION_ENDS']} session ends after A's restart, expected 1")
    if "FAR_RESET" not in await env.b.irq_causes():
        env.fail("B's FAR_RESET interrupt cause is not set after A's restart")
    delivered = env.b.delivered[3].count(special)
    accepted = special in env.a.sent[3]
    dut._log.info(f"restart-cycle message: accepted {accepted}, delivered {delivered} times")
    if not delivered:
        if not accepted:
            env.fail("the message offered after the restart was neither taken nor delivered")
        elif a["INGRESS_DROPS"] == before["INGRESS_DROPS"] and a["RETRY_DISCARDED"] == before["RETRY_DISCARDED"]:
            env.fail("the message offered after the restart was taken, not delivered and not counted")
    env.check_tail_delivered(env.a, new_session[0], "in the new session")
    env.check_tail_delivered(env.b, new_session[1], "in the new session")
    dut._log.info(f"{STATE_NAMES[(await env.a.status())['state']]}; {env.summary()}")
    env.check()


async def apb_setup(bus, address, value):
    bus.psel.value = 1
    bus.penable.value = 0
    bus.pwrite.value = 1
    bus.paddr.value = address
    bus.pwdata.value = value
    bus.pstrb.value = 0xF


async def apb_ready_cycle(env, bus, limit):
    """Hold the access phase from this cycle until pready, and return the cycle it was seen in."""
    dut = env.dut
    for cycle in range(limit):
        await ReadOnly()
        if int(bus.pready.value):
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            # the host leaves pwrite alone in its reads
            bus.psel.value = 0
            bus.penable.value = 0
            bus.pwrite.value = 0
            bus.pstrb.value = 0
            return cycle
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
    return None


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def corners_apb_write_at_reset(dut):
    """A write whose first access cycle is the cycle in which rst_n is low completes in the next
    cycle, before the units reset, and the reset then clears the register. A write whose access
    phase starts in the cycle after that waits with pready low until the block is out of reset, and
    is then taken once."""
    env = Env(dut, mode="pair", seed=SEED + 9)
    await env.start(max_cycles=20_000)
    await env.cycles(40)
    side = env.b
    bus = side.apb.bus

    # Decoded in the reset cycle
    await FallingEdge(dut.clk)
    await apb_setup(bus, REG_TRAIN_TIMEOUT, TRAIN_TIMEOUT_CHANGED)
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    bus.penable.value = 1
    side.rst_n.value = 0
    env.in_reset[side.name] = True
    await ReadOnly()
    if int(bus.pready.value):
        env.fail("pready high in the first access cycle")
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    side.rst_n.value = 1
    env.in_reset[side.name] = False
    seen = await apb_ready_cycle(env, bus, 1)
    if seen != 0:
        env.fail("a write decoded in the cycle of rst_n had no pready in the next cycle")
    await env.cycles(RESET_DELAY + 2)
    timeout = await side.read(REG_TRAIN_TIMEOUT)
    if timeout != TRAIN_TIMEOUT_RESET:
        env.fail(f"TRAIN_TIMEOUT reads {timeout:#x} after the reset, expected {TRAIN_TIMEOUT_RESET:#x}")

    # Access phase from the cycle after rst_n, held through the reset
    await FallingEdge(dut.clk)
    side.rst_n.value = 0
    env.in_reset[side.name] = True
    await apb_setup(bus, REG_TRAIN_TIMEOUT, TRAIN_TIMEOUT_CHANGED)
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    side.rst_n.value = 1
    env.in_reset[side.name] = False
    bus.penable.value = 1
    seen = await apb_ready_cycle(env, bus, RESET_DELAY + 4)
    dut._log.info(f"write held through the reset completed {seen} cycles after its access phase began")
    if seen != RESET_DELAY + 1:
        env.fail(f"write held through the reset completed in cycle {seen}, expected {RESET_DELAY + 1}")
    timeout = await side.read(REG_TRAIN_TIMEOUT)
    if timeout != TRAIN_TIMEOUT_CHANGED:
        env.fail(f"TRAIN_TIMEOUT reads {timeout:#x} after the held write, expected {TRAIN_TIMEOUT_CHANGED:#x}")
    env.check()


# A beat held across rst_n


async def count_takes(env, side, msg_class, message, takes):
    """Append the cycle of every handshake of `message` on `msg_class` of `side` to `takes`."""
    dut = env.dut
    stream = side.sources[msg_class].bus
    while True:
        await FallingEdge(dut.clk)
        await ReadOnly()
        if int(stream.tvalid.value) and int(stream.tready.value):
            if stream.tdata.value.to_unsigned() == int.from_bytes(message, "little"):
                takes.append(env.cycle)
                if len(takes) == 1:
                    side.sent[msg_class].append(message)


def offer_beats(side, messages):
    for msg_class, message in enumerate(messages):
        stream = side.sources[msg_class].bus
        stream.tdata.value = int.from_bytes(message, "little")
        stream.tkeep.value = (1 << len(message)) - 1
        stream.tlast.value = 1
        stream.tvalid.value = 1


async def beats_held_across_reset(dut, low_cycles):
    """A offers a one-beat message on every class while its link trains, so no beat is taken. rst_n
    of A is low at the closing edge of a cycle in which the beats are offered, for `low_cycles`
    edges, and the source holds every beat unchanged throughout. No bound assertion may fire, no
    beat is taken while the ports are closed, and each is taken once after the reset and delivered
    once."""
    env = Env(dut, mode="pair", seed=SEED + 60)
    await env.start(max_cycles=80_000)
    side = env.a
    await env.cycles(200)
    messages = [env.message(env.rng, 32) for _ in range(4)]
    takes = [[] for _ in range(4)]

    await FallingEdge(dut.clk)
    offer_beats(side, messages)
    for msg_class in range(4):
        side.queued[msg_class] += 1
        cocotb.start_soon(count_takes(env, side, msg_class, messages[msg_class], takes[msg_class]))
    for _ in range(4):
        await ReadOnly()
        ready = [index for index in range(4) if int(side.sources[index].bus.tready.value)]
        if ready:
            raise TestFailure(f"setup: s_axis{ready}_tready of A high before a session")
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)

    # Cycle 0: the beats are offered and rst_n is low at its closing edge. The source model clears
    # its bus when it sees the reset, so the testbench drives the beats again at once.
    side.rst_n.value = 0
    env.in_reset[side.name] = True
    await Timer(1, "ns")
    offer_beats(side, messages)
    reset_cycle = env.cycle
    for _ in range(low_cycles):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    side.rst_n.value = 1
    env.in_reset[side.name] = False
    dut._log.info(f"rst_n of A held low for {low_cycles} cycles with a beat held on every class")

    await env.wait_up_both(limit=40_000)
    await env.traffic(env.a, 2)
    await env.traffic(env.b, 2)
    await env.drain(limit=30_000)
    for msg_class in range(4):
        seen = [cycle - reset_cycle for cycle in takes[msg_class]]
        dut._log.info(f"class {msg_class} beat taken in cycles {seen} counted from cycle 0")
        if len(seen) != 1:
            env.fail(f"class {msg_class} beat held across rst_n taken {len(seen)} times")
        elif seen[0] < low_cycles + 2:
            env.fail(f"class {msg_class} beat taken in cycle {seen[0]}, while the ports were closed")
        copies = env.b.delivered[msg_class].count(messages[msg_class])
        if copies != 1:
            env.fail(f"class {msg_class} beat held across rst_n delivered {copies} times")
    dut._log.info(env.summary())
    env.check()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def corners_beat_held_one_cycle_reset(dut):
    """A beat held on every class across an rst_n pulse of one cycle."""
    await beats_held_across_reset(dut, 1)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def corners_beat_held_long_reset(dut):
    """A beat held on every class across an rst_n that is low for six cycles."""
    await beats_held_across_reset(dut, 6)


# A master reset with the block


def waiting_classes(side):
    """Classes of `side` whose source offers a beat that is not taken in this cycle."""
    return [
        index
        for index, source in enumerate(side.sources)
        if int(source.bus.tvalid.value) and not int(source.bus.tready.value)
    ]


async def wait_all_waiting(env, side, run, limit):
    """Return in the last cycle of a run of `run` cycles in which every class of `side` has a beat
    waiting, sampled after the falling edge."""
    count = 0
    for _ in range(limit):
        await FallingEdge(env.dut.clk)
        await ReadOnly()
        count = count + 1 if len(waiting_classes(side)) == 4 else 0
        if count == run:
            return
    raise TestFailure(f"setup: no run of {run} cycles with a beat waiting on every class of {side.name}")


async def sources_dropped_at_reset(dut, low_cycles, session):
    """Every class of A offers a beat that is not taken, because the link has no session yet or,
    with a session, because B's outputs are held and the class has run out of credit. A's sources
    share its rst_n, so they drop tvalid in cycle 0 (the cycle at whose closing edge rst_n is low)
    and stay idle until the ports open in cycle k + 3, when they offer their messages again. No
    bound assertion may fire, and every message that A offers after the reset is delivered once
    and in order."""
    if session:
        env = await start_pair(dut, seed=SEED + 61 + low_cycles, max_cycles=100_000)
        env.a.gaps_allowed = env.b.gaps_allowed = 1
        for sink in env.b.sinks:
            sink.pause = True
        await env.traffic(env.a, 24, sizes=(256,))
        await wait_all_waiting(env, env.a, 64, 20_000)
    else:
        env = Env(dut, mode="pair", seed=SEED + 65 + low_cycles)
        await env.start(max_cycles=80_000)
        await env.cycles(200)
        if (await env.a.status())["confirmed"]:
            raise TestFailure("setup: A has a confirmed session 200 cycles after its reset")
        await env.traffic(env.a, 3, sizes=(96,))
        await wait_all_waiting(env, env.a, 8, 100)
    side = env.a
    dut._log.info(f"every class of A has a beat waiting in cycle {env.cycle}, the cycle before rst_n falls")

    # Cycle 0
    await FallingEdge(dut.clk)
    side.rst_n.value = 0
    env.in_reset[side.name] = True
    for source in side.sources:
        source.pause = True
    await ReadOnly()
    offered = [index for index in range(4) if int(side.sources[index].bus.tvalid.value)]
    if offered:
        raise TestFailure(f"setup: s_axis{offered}_tvalid of A still high in cycle 0")
    for _ in range(low_cycles):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    side.rst_n.value = 1
    env.in_reset[side.name] = False
    after_reset = marks(side)

    # The sources drive again from the edge that starts cycle k + 3
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    for source in side.sources:
        source.pause = False
    for sink in env.b.sinks:
        sink.pause = False
    dut._log.info(f"rst_n of A low for {low_cycles} cycles, {side.flushed} offered messages dropped by the sources")

    await env.wait_up_both(limit=40_000)
    await env.traffic(env.a, 2)
    await env.traffic(env.b, 2)
    await env.drain(limit=60_000)
    env.check_tail_delivered(env.a, after_reset, "after A's reset")
    dut._log.info(f"lost A->B {env.a.skipped}, B->A {env.b.skipped}; {env.summary()}")
    env.check()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def corners_source_reset_one_cycle(dut):
    """Sources reset with A by a one-cycle pulse while the link trains."""
    await sources_dropped_at_reset(dut, 1, session=False)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def corners_source_reset_three_cycles(dut):
    """Sources reset with A by a pulse of three cycles while the link trains."""
    await sources_dropped_at_reset(dut, 3, session=False)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def corners_source_reset_no_credit_one_cycle(dut):
    """Sources reset with A by a one-cycle pulse in a session, every class out of credit."""
    await sources_dropped_at_reset(dut, 1, session=True)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def corners_source_reset_no_credit_three_cycles(dut):
    """Sources reset with A by a pulse of three cycles in a session, every class out of credit."""
    await sources_dropped_at_reset(dut, 3, session=True)


async def apb_master_reset(env, side, setup_at, access_at, drop_at):
    """A write of TRAIN_TIMEOUT by a master that shares rst_n of `side`, which is low in cycle 0
    alone: setup phase from cycle `setup_at`, access phase from `access_at` (None for none) and the
    bus dropped in cycle `drop_at`. Returns the cycles with apb_pready high."""
    dut = env.dut
    bus = side.apb.bus
    ready = []
    for cycle in range(setup_at, 2):
        await FallingEdge(dut.clk)
        if cycle == setup_at:
            await apb_setup(bus, REG_TRAIN_TIMEOUT, TRAIN_TIMEOUT_CHANGED)
        if cycle == access_at:
            bus.penable.value = 1
        if cycle == drop_at:
            bus.psel.value = 0
            bus.penable.value = 0
            bus.pwrite.value = 0
            bus.pstrb.value = 0
        side.rst_n.value = int(cycle != 0)
        env.in_reset[side.name] = cycle == 0
        await ReadOnly()
        if int(bus.pready.value):
            ready.append(cycle)
        await RisingEdge(dut.clk)
    return ready


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def corners_apb_master_reset(dut):
    """An APB master that shares rst_n of B drops its transfer as a one-cycle pulse of rst_n begins:
    a setup phase in cycle 0 dropped in cycle 1, a setup phase in cycle -1 dropped in cycle 0, and
    transfers whose first access cycle is cycle 0 or cycle -1, dropped in the next cycle while
    apb_pready is high. No bound assertion may fire, apb_pready is high only in the cycle after a
    first access cycle, and TRAIN_TIMEOUT reads its reset value after each pulse."""
    env = Env(dut, mode="pair", seed=SEED + 69)
    await env.start(max_cycles=20_000)
    await env.cycles(40)
    side = env.b
    cases = [
        ("setup phase in cycle 0", 0, None, 1, []),
        ("setup phase in cycle -1", -1, None, 0, []),
        ("first access cycle 0", -1, 0, 1, [1]),
        ("first access cycle -1", -2, -1, 0, [0]),
    ]
    for label, setup_at, access_at, drop_at, expected in cases:
        ready = await apb_master_reset(env, side, setup_at, access_at, drop_at)
        dut._log.info(f"{label}: apb_pready high in cycles {ready}")
        if ready != expected:
            env.fail(f"{label}: apb_pready high in cycles {ready}, expected {expected}")
        await env.cycles(RESET_DELAY + 4)
        timeout = await side.read(REG_TRAIN_TIMEOUT)
        if timeout != TRAIN_TIMEOUT_RESET:
            env.fail(f"{label}: TRAIN_TIMEOUT reads {timeout:#x} after the pulse, expected {TRAIN_TIMEOUT_RESET:#x}")
    env.check()


# A beat lost in the hold buffer RAM

HOLD_SLOTS = 32
HOLD_BEATS = 8
FATAL_RECEIVE_STATE = 1 << 5


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def corners_hold_ram_loss_restart(dut):
    """A->B flit S is lost on the channel, and while S + 1 waits in B's hold buffer two bits of one
    64-bit group of its beat 3 are flipped in the RAM. After the replay of S, B's hold buffer stops
    S + 1 after three beats and B fails with RECEIVE_STATE alone. After CTRL.RESTART on both sides,
    every message sent in the new session arrives intact, nothing is delivered that was not sent, and
    the losses are counted."""
    from test_events import (
        REG_FATAL_CAUSE,
        STATE_FAILED,
        MessageTracker,
        check_losses_counted,
        marks_after_session_end,
        session_ends,
        wait_state,
    )

    env = await start_pair(dut, seed=SEED + 12, max_cycles=100_000)
    env.a.gaps_allowed = env.b.gaps_allowed = 1
    trackers = (MessageTracker(env, env.a), MessageTracker(env, env.b))
    gap_seq = seq_add(env.mon_ab.next_seq, 12)
    held_seq = seq_add(gap_seq, 1)
    gap = FlitCorrupter(seq=gap_seq)
    env.mon_ab.policies.append(gap)
    hold = dut.u_link_b.u_hold_buffer
    slot = held_seq % HOLD_SLOTS
    await env.traffic(env.a, 12, sizes=(64, 256))
    await env.traffic(env.b, 4)
    await wait_for(env, lambda: hold.slot_valid.value.to_unsigned() >> slot & 1, 20_000, f"flit {held_seq} held at B")

    # Flip between two edges, after the flit was written whole
    await FallingEdge(dut.clk)
    memory = hold.u_store.u_data.memory
    row = slot * HOLD_BEATS + 3
    value = memory[row].value.to_unsigned() ^ (0b11 << 70)
    memory[row].value = value
    await ReadOnly()
    if memory[row].value.to_unsigned() != value:
        env.fail("the flip did not reach the hold buffer RAM")
    dut._log.info(f"flit {gap_seq} lost, beat 3 of held flit {held_seq} flipped in slot {slot}")

    took = await wait_state(env, env.b, (STATE_FAILED,), 4_000, "B in the failed state")
    dut._log.info(f"B failed {took} cycles after the flip")
    fatal = await env.b.read(REG_FATAL_CAUSE)
    if fatal != FATAL_RECEIVE_STATE:
        env.fail(f"B FATAL_CAUSE reads {fatal:#x}, expected {FATAL_RECEIVE_STATE:#x} (RECEIVE_STATE)")
    if not gap.hits:
        env.fail(f"flit {gap_seq} was never corrupted")
    await env.cycles(500)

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
    await env.traffic(env.a, 6)
    await env.traffic(env.b, 4)
    await env.drain(limit=40_000)
    if (await env.b.status())["state"] != STATE_UP:
        env.fail("B is not up after the new session's traffic")
    a = await env.a.counters()
    b = await env.b.counters()
    dut._log.info(f"A counters {a}")
    dut._log.info(f"B counters {b}")
    env.check_tail_delivered(env.a, after_restart[0], "after the restart")
    env.check_tail_delivered(env.b, after_restart[1], "after the restart")
    check_losses_counted(env, env.a, a, "at the restart")
    check_losses_counted(env, env.b, b, "at the restart")
    # Only flit S + 1 leaves the hold buffer, without its tail. The flits held behind it are
    # dropped in the hold buffer, never released, and so not counted.
    await check_receive_discarded(env, {env.a: 0, env.b: 1})
    dut._log.info(f"lost A->B {env.a.skipped}, B->A {env.b.skipped}; {env.summary()}")
    env.check()


async def check_receive_discarded(env, expected):
    for side, flits in expected.items():
        count = await side.read(REG_RECEIVE_DISCARDED)
        env.dut._log.info(f"{side.name} RECEIVE_DISCARDED {count}, expected {flits}")
        if count != flits:
            env.fail(f"{side.name} RECEIVE_DISCARDED reads {count}, expected {flits}")


# A bit flipped in a retry slot

RETRY_SLOTS = 64
RETRY_SLOT_WORDS = 4


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def corners_retry_ram_upset(dut):
    """A->B flit S is lost on the channel, and one bit of word 1 of its retry slot at A is flipped
    in the RAM before the NAK comes back. The check bits correct the bit on the replay read, so the
    replay passes B's CRC, no fatal cause is raised, and both streams stay intact."""
    from test_events import REG_FATAL_CAUSE

    env = await start_pair(dut, seed=SEED + 13, max_cycles=60_000)
    before_a = await env.a.counters()
    before_b = await env.b.counters()
    gap_seq = seq_add(env.mon_ab.next_seq, 12)
    gap = FlitCorrupter(seq=gap_seq)
    env.mon_ab.policies.append(gap)
    await env.traffic(env.a, 12, sizes=(64, 256))
    await env.traffic(env.b, 4)
    await wait_for(env, lambda: gap.hits, 20_000, f"payload flit {gap_seq}")

    # Flip between two edges. Word 1 left the write buffer long before the flit reached the lanes.
    await FallingEdge(dut.clk)
    memory = dut.u_link_a.u_replay.u_buffer.u_ram.u_data.memory
    row = (gap_seq % RETRY_SLOTS) * RETRY_SLOT_WORDS + 1
    value = memory[row].value.to_unsigned() ^ (1 << 300)
    memory[row].value = value
    await ReadOnly()
    if memory[row].value.to_unsigned() != value:
        env.fail("the flip did not reach the retry buffer RAM")
    dut._log.info(f"flit {gap_seq} lost, bit 300 of word 1 flipped in its retry slot")

    await env.drain(limit=20_000)
    a = await env.a.counters()
    b = await env.b.counters()
    dut._log.info(f"A counters {a}")
    dut._log.info(f"B counters {b}")
    for side, name in ((env.a, "A"), (env.b, "B")):
        fatal = await side.read(REG_FATAL_CAUSE)
        if fatal:
            env.fail(f"{name} FATAL_CAUSE reads {fatal:#x}, expected 0")
        if (await side.status())["state"] != STATE_UP:
            env.fail(f"{name} is not up after the replay")
    if b["CRC_ERRORS"] != before_b["CRC_ERRORS"]:
        env.fail(f"B counted {b['CRC_ERRORS'] - before_b['CRC_ERRORS']} CRC errors, so the replay "
                 "carried the flipped bit")
    replays = a["REPLAYS_SELECTIVE"] + a["REPLAYS_GOBACK"]
    if replays == before_a["REPLAYS_SELECTIVE"] + before_a["REPLAYS_GOBACK"]:
        env.fail("A did not replay the lost flit")
    dut._log.info(env.summary())


# A bit flipped on the hold buffer's way out

# Fields of a hold buffer output queue entry, from the least significant bit: last, first, beat
# data (256)
OUT_ENTRY_FIRST_BIT = 1
OUT_ENTRY_DATA_LOW = 2
FLIPPED_FLIT_BYTE = 12


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def corners_hold_output_upset_restart(dut):
    """A->B flit S is lost on the channel, so S + 1 and the flits after it wait in B's hold buffer.
    When the replay of S has passed and beat 0 of S + 1 sits at the head of the hold buffer's output
    queue, one payload bit of that entry is flipped. The unpacker's release check fails the flit, B
    fails with RECEIVE_STATE alone, and no corrupted message is delivered. B counts in
    RECEIVE_DISCARDED the flits from S + 1 to the last one it accepted, and A counts none. After
    CTRL.RESTART on both sides every message sent in the new session arrives intact. A's traffic is
    short enough that all its flits are on the wire before the replay, so the flits B accepted
    are the ones the monitor saw."""
    from test_events import (
        REG_FATAL_CAUSE,
        STATE_FAILED,
        CommitMarks,
        MessageTracker,
        check_losses_counted,
        marks_after_session_end,
        session_ends,
        wait_state,
    )

    env = await start_pair(dut, seed=SEED + 13, max_cycles=100_000)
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

    # Flip between two edges, while beat 0 of the held flit waits at the head of the queue
    flipped = False
    for _ in range(4_000):
        await FallingEdge(dut.clk)
        if not hold.out_count.value.to_unsigned() or hold.release_seq.value.to_unsigned() != held_seq:
            continue
        entry = hold.out_entry[hold.out_read.value.to_unsigned()]
        value = entry.value.to_unsigned()
        if not value >> OUT_ENTRY_FIRST_BIT & 1:
            continue
        value ^= 1 << (OUT_ENTRY_DATA_LOW + 8 * FLIPPED_FLIT_BYTE + 2)
        entry.value = value
        await ReadOnly()
        if entry.value.to_unsigned() != value:
            env.fail("the flip did not reach the hold buffer's output queue")
        flipped = True
        break
    if not flipped:
        env.fail(f"beat 0 of flit {held_seq} never reached the head of B's output queue")
    dut._log.info(f"flit {gap_seq} lost, byte {FLIPPED_FLIT_BYTE} of held flit {held_seq} flipped on its way out")
    sent_at_flip = env.mon_ab.next_seq

    took = await wait_state(env, env.b, (STATE_FAILED,), 4_000, "B in the failed state")
    dut._log.info(f"B failed {took} cycles after the flip")
    fatal = await env.b.read(REG_FATAL_CAUSE)
    if fatal != FATAL_RECEIVE_STATE:
        env.fail(f"B FATAL_CAUSE reads {fatal:#x}, expected {FATAL_RECEIVE_STATE:#x} (RECEIVE_STATE)")
    if not gap.hits:
        env.fail(f"flit {gap_seq} was never corrupted")
    await env.cycles(500)

    # Flits B accepted from the flipped one on, by the receiver model, and the scoreboard's view:
    # every message that ends before the flipped flit is delivered and none from it on.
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
    if lost_flits < 2:
        env.fail(f"only {lost_flits} flits from {held_seq} on, so no flit was released behind the flipped one")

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
    await env.traffic(env.a, 6)
    await env.traffic(env.b, 4)
    await env.drain(limit=40_000)
    if (await env.b.status())["state"] != STATE_UP:
        env.fail("B is not up after the new session's traffic")
    a = await env.a.counters()
    b = await env.b.counters()
    env.check_tail_delivered(env.a, after_restart[0], "after the restart")
    env.check_tail_delivered(env.b, after_restart[1], "after the restart")
    check_losses_counted(env, env.b, b, "at the restart")
    # A's lost messages end in flits that B accepted, so B counts them and A's own counters may not
    await check_receive_discarded(env, {env.a: 0, env.b: lost_flits})
    if sum(env.a.skipped) and not lost_flits:
        env.fail(f"A lost {sum(env.a.skipped)} messages, but no flit of them was lost at B")
    dut._log.info(f"lost A->B {env.a.skipped}, B->A {env.b.skipped}; {env.summary()}")
    env.check()


# pytest entry points

def run_corners(testcase):
    """Runs one test of this file on the shared pair build, bound checkers included."""
    from test_top import PAIR_SOURCES, run_top

    run_top("top_pair", "um_pair_tb", PAIR_SOURCES, testcase, test_module="test_corners")


CORNER_TESTS = [
    "corners_short_reset_under_traffic",
    "corners_one_cycle_reset",
    "corners_late_lane_lock",
    "corners_reversed_dead_lane",
    "corners_noise_lane_degrade",
    "corners_error_after_first_up",
    "corners_lost_nak",
    "corners_lost_ack",
    "corners_lost_nak_under_load",
    "corners_cex1_out_of_window_nak",
    "corners_cex2_stale_check_block",
    "corners_cex3_stale_payload_after_reset",
    "corners_cex4_goback_overtaken_by_ack",
    "corners_cex5_reset_side_joins_old_session",
    "corners_cex6_slot_rewritten_during_replay",
    "corners_cex7_lost_exchange_block",
    "corners_far_reset_x2",
    "corners_idle_lanes_lose_detect",
    "corners_restart_first_cycle",
    "corners_first_cycle_every_port",
    "corners_apb_write_at_reset",
    "corners_beat_held_one_cycle_reset",
    "corners_beat_held_long_reset",
    "corners_source_reset_one_cycle",
    "corners_source_reset_three_cycles",
    "corners_source_reset_no_credit_one_cycle",
    "corners_source_reset_no_credit_three_cycles",
    "corners_apb_master_reset",
    "corners_hold_ram_loss_restart",
    "corners_retry_ram_upset",
    "corners_hold_output_upset_restart",
]


@pytest.mark.parametrize("testcase", CORNER_TESTS)
def test_corners(testcase):
    run_corners(testcase)

