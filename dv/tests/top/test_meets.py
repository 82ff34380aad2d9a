"""Register writes that meet a change of link state, ingress events that meet on one counter, and the
first cycle after a one-cycle reset."""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import modelpath  # noqa: E402,F401

from env import (  # noqa: E402
    COUNTER_NAMES,
    REG_COUNTERS,
    REG_CTRL,
    REG_ID,
    REG_TRAIN_TIMEOUT,
    RESET_DELAY,
    STATE_NAMES,
    Env,
)
from test_corners import open_ports  # noqa: E402
from test_events import (  # noqa: E402
    CTRL_DISABLED,
    CTRL_RESTART,
    CTRL_RUN,
    DEFAULT_TRAIN_TIMEOUT,
    STATE_DISABLED,
    STATE_EXCHANGE,
    STATE_LOCK,
    STATE_RETRAIN,
    STATE_UP,
    CommitMarks,
    MessageTracker,
    ReservedRecordForger,
    check_acknowledged_delivered,
    check_losses_counted,
    expect_counter,
    marks_after_session_end,
    session_ends,
    start_pair,
    wait_for,
    wait_state,
)
from test_top import SEED  # noqa: E402

CTRL_RETRAIN = 0xF5
CTRL_LANES_01 = 0x31
CTRL_LANES_ZERO = 0x01
ID_VALUE = 0x554D4C4C
TRAIN_TIMEOUT_CHANGED = 0x5000
TRAIN_TIMEOUT_LOWERED = 1000


async def counter(side, name):
    return await side.read(REG_COUNTERS + 4 * COUNTER_NAMES.index(name))


async def widths_and_maps(side):
    status = await side.status()
    return status["state"], status["tx_width"], status["rx_width"], status["tx_map"], status["rx_map"]


# CTRL.RESTART written again while the first restart is in progress


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def meets_restart_twice(dut):
    """CTRL.RESTART on A under traffic both ways, and again as soon as the first write completes,
    before A's session has ended. The second write has no further effect: A and B each count one
    session end, B sets FAR_RESET, the messages in flits that the far end acknowledged are
    delivered, every loss is counted, and the new session delivers every message once."""
    env = await start_pair(dut, seed=SEED + 301, max_cycles=80_000)
    env.a.gaps_allowed = env.b.gaps_allowed = 1
    trackers = (MessageTracker(env, env.a), MessageTracker(env, env.b))
    commits_ab = CommitMarks()
    commits_ba = CommitMarks()
    env.mon_ab.policies.append(commits_ab)
    env.mon_ba.policies.append(commits_ba)
    await env.traffic(env.a, 30)
    await env.traffic(env.b, 30)
    await env.cycles(700)

    before = [await session_ends(side) for side in (env.a, env.b)]
    floor_ab = commits_ab.acknowledged(env.mon_ab)
    floor_ba = commits_ba.acknowledged(env.mon_ba)
    await env.a.write(REG_CTRL, CTRL_RESTART)
    first_done = env.cycle
    await env.a.write(REG_CTRL, CTRL_RESTART)
    second_done = env.cycle
    between = await session_ends(env.a)
    dut._log.info(
        f"second CTRL.RESTART completed {second_done - first_done} cycles after the first, A session ends "
        f"{before[0]} before and {between} just after it"
    )
    if between != before[0]:
        env.fail("A's session had already ended when the second CTRL.RESTART completed, so the case was not reached")

    after_restart = [
        await marks_after_session_end(env, side, tracker, count)
        for side, tracker, count in zip((env.a, env.b), trackers, before)
    ]
    took = await env.wait_up_both(limit=40_000)
    dut._log.info(f"up again {took} cycles after the session ends")
    await env.traffic(env.a, 4)
    await env.traffic(env.b, 4)
    await env.drain(limit=60_000)
    a = await env.a.counters()
    b = await env.b.counters()
    dut._log.info(f"A counters {a}")
    dut._log.info(f"B counters {b}")
    expect_counter(env, "A", a, "SESSION_ENDS", before[0] + 1)
    expect_counter(env, "B", b, "SESSION_ENDS", before[1] + 1)
    if "FAR_RESET" not in await env.b.irq_causes():
        env.fail("B's FAR_RESET cause is not set after A's restart")
    env.check_tail_delivered(env.a, after_restart[0], "after the restart")
    env.check_tail_delivered(env.b, after_restart[1], "after the restart")
    check_acknowledged_delivered(env, env.a, floor_ab, "before the restart")
    check_acknowledged_delivered(env, env.b, floor_ba, "before the restart")
    check_losses_counted(env, env.a, a, "at its restart")
    check_losses_counted(env, env.b, b, "at its session end")
    dut._log.info(f"lost A->B {env.a.skipped}, B->A {env.b.skipped}; {env.summary()}")
    env.check()


# A message offered after CTRL.RESTART and before the session end


async def watch_handshakes(env, bus, log):
    while True:
        await RisingEdge(env.dut.clk)
        if bus.tvalid.value and bus.tready.value and bus.tlast.value:
            log.append(env.cycle)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def meets_message_after_restart(dut):
    """CTRL.RESTART on A while classes 0-2 carry traffic. Two one-beat messages are offered on A's idle
    class 3, one in the cycle after the write completes and one 12 cycles later, both before A's
    session ends. Each is taken, neither is delivered, and A counts them in INGRESS_DROPS."""
    env = await start_pair(dut, seed=SEED + 302, max_cycles=80_000)
    env.a.gaps_allowed = env.b.gaps_allowed = 1
    await env.traffic(env.a, 12, classes=(0, 1, 2))
    await env.traffic(env.b, 12)
    await env.cycles(800)
    if not env.a.sources[3].idle():
        env.fail("A's class 3 source is busy before the restart")
    handshakes = []
    cocotb.start_soon(watch_handshakes(env, env.a.sources[3].bus, handshakes))
    drops_before = await counter(env.a, "INGRESS_DROPS")
    ends_before = await session_ends(env.a)

    await env.a.write(REG_CTRL, CTRL_RESTART)
    written = env.cycle
    late = [env.message(env.rng, 32), env.message(env.rng, 32)]
    env.a.sources[3].send_nowait(late[0])
    env.a.queued[3] += 1
    await env.cycles(12)
    env.a.sources[3].send_nowait(late[1])
    env.a.queued[3] += 1
    env.a.lost_ok[3] += 2

    ended = None
    while env.cycle - written < 20_000:
        if await session_ends(env.a) > ends_before:
            ended = env.cycle
            break
    if ended is None:
        env.fail("A's session did not end after CTRL.RESTART")
        ended = env.cycle
    taken = [cycle - written for cycle in handshakes]
    dut._log.info(f"class 3 messages taken {taken} cycles after the write, session end seen {ended - written} cycles after it")
    if len([cycle for cycle in handshakes if cycle <= ended]) != 2:
        env.fail(f"{len(handshakes)} of the two messages offered before the session end were taken before it ({taken})")

    await env.wait_up_both(limit=40_000)
    await env.traffic(env.a, 3)
    await env.traffic(env.b, 3)
    await env.drain(limit=60_000)
    for index, message in enumerate(late):
        copies = env.b.delivered[3].count(message)
        if copies:
            env.fail(f"message {index} offered after CTRL.RESTART delivered {copies} times, expected discarded")
    drops = await counter(env.a, "INGRESS_DROPS") - drops_before
    dut._log.info(f"A INGRESS_DROPS grew by {drops}")
    if drops < 2:
        env.fail(f"A INGRESS_DROPS grew by {drops}, expected at least the two messages offered after the restart")
    dut._log.info(env.summary())
    env.check()


# CTRL.RETRAIN while the link is not up


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def meets_retrain_not_up(dut):
    """CTRL.RETRAIN is written to A in lock and in exchange during bring-up, while A is in retrain after a
    first CTRL.RETRAIN, and while A is disabled. Only the first request, made while up, retrains:
    RETRAINS reads 1 at A at the end, and the RETRAIN cause is clear at both sides before it."""
    env = Env(dut, mode="pair", seed=SEED + 303)
    for lane in range(4):
        env.ab.corrupt_blocks(lane)
        env.ba.corrupt_blocks(lane)
    await env.start(max_cycles=120_000)

    # Lock on both sides, then exchange at A with B held in lock
    await env.cycles(3000)
    state = (await env.a.status())["state"]
    if state != STATE_LOCK:
        env.fail(f"A in {STATE_NAMES[state]} with no good block, expected lock")
    await env.a.write(REG_CTRL, CTRL_RETRAIN)
    for lane in range(4):
        env.ba.heal_blocks(lane)
    await wait_state(env, env.a, (STATE_EXCHANGE,), 15_000, "A in exchange", step=8)
    await env.a.write(REG_CTRL, CTRL_RETRAIN)
    await env.cycles(200)
    state = (await env.a.status())["state"]
    dut._log.info(f"A in {STATE_NAMES[state]} 200 cycles after CTRL.RETRAIN in exchange")
    if state != STATE_EXCHANGE:
        env.fail(f"A left exchange for {STATE_NAMES[state]} after CTRL.RETRAIN there")
    for lane in range(4):
        env.ab.heal_blocks(lane)
    took = await env.wait_up_both(limit=40_000)
    dut._log.info(f"up {took} cycles after the blocks were healed")
    for side in (env.a, env.b):
        retrains = await counter(side, "RETRAINS")
        if retrains:
            env.fail(f"{side.name} RETRAINS reads {retrains} after requests made only while not up")
        if "RETRAIN" in await side.irq_causes():
            env.fail(f"{side.name} RETRAIN cause set after requests made only while not up")

    # While up, then again in the retrain state
    await env.traffic(env.a, 6)
    await env.traffic(env.b, 6)
    await env.cycles(300)
    await env.a.write(REG_CTRL, CTRL_RETRAIN)
    await wait_state(env, env.a, (STATE_RETRAIN,), 200, "A in retrain", step=1)
    await env.cycles(100)
    await env.a.write(REG_CTRL, CTRL_RETRAIN)
    state = (await env.a.status())["state"]
    if state != STATE_RETRAIN:
        env.fail(f"A in {STATE_NAMES[state]} just after the second CTRL.RETRAIN, expected retrain")
    await env.wait_up_both(limit=40_000)
    await env.drain(limit=40_000)
    retrains = await counter(env.a, "RETRAINS")
    if retrains != 1:
        env.fail(f"A RETRAINS reads {retrains} after one request while up and one in retrain, expected 1")

    # While disabled
    await env.a.write(REG_CTRL, CTRL_DISABLED)
    await wait_state(env, env.a, (STATE_DISABLED,), 50, "A disabled", step=1)
    await env.a.write(REG_CTRL, CTRL_RETRAIN & ~1)
    await env.cycles(500)
    state = (await env.a.status())["state"]
    if state != STATE_DISABLED:
        env.fail(f"A in {STATE_NAMES[state]} after CTRL.RETRAIN with ENABLE clear, expected disabled")
    await env.a.write(REG_CTRL, CTRL_RUN)
    await env.wait_up_both(limit=40_000)
    await env.traffic(env.a, 3)
    await env.traffic(env.b, 3)
    await env.drain(limit=40_000)
    retrains = await counter(env.a, "RETRAINS")
    if retrains != 1:
        env.fail(f"A RETRAINS reads {retrains} at the end, expected 1")
    dut._log.info(env.summary())
    env.check()


# CTRL.LANES changed while the link is up


async def hold_width(env, label, width, cycles):
    """STATUS keeps `width` both ways on both sides, up, for `cycles`."""
    start = env.cycle
    while env.cycle - start < cycles:
        for side in (env.a, env.b):
            state, tx_width, rx_width, _, _ = await widths_and_maps(side)
            if state != STATE_UP or tx_width != width or rx_width != width:
                env.fail(
                    f"{label}: {side.name} {STATE_NAMES[state]} at tx x{tx_width} rx x{rx_width}, expected up at x{width}"
                )
                return
        await env.cycles(128)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def meets_lanes_while_up(dut):
    """CTRL.LANES is set to 0x3 on A while the link is up at x4 under traffic. The link stays up at x4
    until the next lock, which a CTRL.RETRAIN then starts, and comes back at x2 on lanes 0-1 both
    ways. LANES zero, written while up at x2, reads back zero and after the next retrain gives x4.
    No message is lost across either retrain."""
    env = await start_pair(dut, seed=SEED + 304, max_cycles=120_000)
    await env.traffic(env.a, 20)
    await env.traffic(env.b, 20)
    await env.cycles(300)

    await env.a.write(REG_CTRL, CTRL_LANES_01)
    value = await env.a.read(REG_CTRL)
    if value != CTRL_LANES_01:
        env.fail(f"A CTRL reads {value:#x} after a write of {CTRL_LANES_01:#x}")
    await hold_width(env, "LANES 0x3 before the next lock", 4, 3000)
    await env.a.write(REG_CTRL, CTRL_LANES_01 | 0x4)
    await wait_state(env, env.a, (STATE_RETRAIN, STATE_LOCK), 200, "A leaving up", step=1)
    await env.wait_up_both(limit=40_000)
    for side in (env.a, env.b):
        state, tx_width, rx_width, tx_map, rx_map = await widths_and_maps(side)
        dut._log.info(f"{side.name} after the lock with LANES 0x3: x{tx_width}/x{rx_width}, maps {tx_map} {rx_map}")
        if (tx_width, rx_width, tx_map, rx_map) != (2, 2, [0, 1], [0, 1]):
            env.fail(
                f"{side.name} at tx x{tx_width} {tx_map} rx x{rx_width} {rx_map} after LANES 0x3 on A, "
                "expected x2 on lanes 0-1 both ways"
            )
    await env.traffic(env.a, 6)
    await env.traffic(env.b, 6)

    await env.a.write(REG_CTRL, CTRL_LANES_ZERO)
    value = await env.a.read(REG_CTRL)
    if value != CTRL_LANES_ZERO:
        env.fail(f"A CTRL reads {value:#x} after a write of {CTRL_LANES_ZERO:#x}")
    await hold_width(env, "LANES zero before the next lock", 2, 2000)
    await env.a.write(REG_CTRL, CTRL_LANES_ZERO | 0x4)
    await wait_state(env, env.a, (STATE_RETRAIN, STATE_LOCK), 200, "A leaving up", step=1)
    await env.wait_up_both(limit=40_000)
    for side in (env.a, env.b):
        state, tx_width, rx_width, tx_map, rx_map = await widths_and_maps(side)
        if (tx_width, rx_width) != (4, 4):
            env.fail(f"{side.name} at tx x{tx_width} rx x{rx_width} after LANES zero on A, expected x4")
    await env.traffic(env.a, 4)
    await env.traffic(env.b, 4)
    await env.drain(limit=60_000)
    a = await env.a.counters()
    expect_counter(env, "A", a, "RETRAINS", 2)
    expect_counter(env, "A", a, "SESSION_ENDS", 0)
    dut._log.info(env.summary())
    env.check()


# TRAIN_TIMEOUT lowered below the time already spent in exchange


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def meets_train_timeout_lowered(dut):
    """A waits in exchange while B is held in lock. 3,000 cycles into the exchange A's TRAIN_TIMEOUT is
    lowered to 1,000. The change takes effect at once, and the time-out has already passed, so A
    returns to lock within a few cycles instead of counting on. The link then comes up once the
    blocks are healed and TRAIN_TIMEOUT is back at its reset value."""
    env = Env(dut, mode="pair", seed=SEED + 305)
    for lane in range(4):
        env.ab.corrupt_blocks(lane)
    await env.start(max_cycles=80_000)
    await wait_state(env, env.a, (STATE_EXCHANGE,), 15_000, "A in exchange", step=1)
    entered = env.cycle
    await env.cycles(3000)
    state = (await env.a.status())["state"]
    b_state = (await env.b.status())["state"]
    if state != STATE_EXCHANGE or b_state != STATE_LOCK:
        env.fail(f"A in {STATE_NAMES[state]} and B in {STATE_NAMES[b_state]}, expected exchange and lock")
    await env.a.write(REG_TRAIN_TIMEOUT, TRAIN_TIMEOUT_LOWERED)
    written = env.cycle
    left = None
    while env.cycle - written < 4000:
        if (await env.a.status())["state"] != STATE_EXCHANGE:
            left = env.cycle - written
            break
    dut._log.info(
        f"TRAIN_TIMEOUT lowered {written - entered} cycles into the exchange, A left exchange "
        f"{left} cycles after the write"
    )
    if left is None or left > 16:
        env.fail(f"A left exchange {left} cycles after TRAIN_TIMEOUT was lowered below the time spent there")

    await env.a.write(REG_TRAIN_TIMEOUT, DEFAULT_TRAIN_TIMEOUT)
    for lane in range(4):
        env.ab.heal_blocks(lane)
    await env.wait_up_both(limit=40_000)
    await env.traffic(env.a, 3)
    await env.traffic(env.b, 3)
    await env.drain(limit=30_000)
    env.check()


# Short and broken messages on all four classes in one cycle


async def offer_on_every_class(env, side, beats):
    """Drive one one-beat message per class in the same cycle once every class is ready. Returns the
    cycle of each handshake."""
    dut = env.dut
    buses = [source.bus for source in side.sources]
    for _ in range(2000):
        await FallingEdge(dut.clk)
        await ReadOnly()
        if all(int(bus.tready.value) for bus in buses):
            break
    await FallingEdge(dut.clk)
    for bus, (data, keep) in zip(buses, beats):
        bus.tdata.value = int.from_bytes(data, "little")
        bus.tkeep.value = keep
        bus.tlast.value = 1
        bus.tvalid.value = 1
    taken = [None] * 4
    for _ in range(200):
        await RisingEdge(dut.clk)
        for index, bus in enumerate(buses):
            if taken[index] is None and int(bus.tvalid.value) and int(bus.tready.value):
                taken[index] = env.cycle
        await FallingEdge(dut.clk)
        for index, bus in enumerate(buses):
            if taken[index] is not None:
                bus.tvalid.value = 0
        if None not in taken:
            break
    return taken


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def meets_ingress_every_class(dut):
    """A 4-byte message is taken on all four classes of A in one cycle, then a 10-byte message (TKEEP
    ending inside a dword) on all four in one cycle. A counts four drops and four aborts, sets INGRESS,
    and B delivers none of them and every good message around them."""
    env = await start_pair(dut, seed=SEED + 306, max_cycles=60_000)
    await env.traffic(env.a, 3)
    await env.traffic(env.b, 3)
    await env.drain(limit=20_000)
    for side in (env.a, env.b):
        await side.write(0x014, 0x7FF)

    short = [(env.message(env.rng, 4), 0xF) for _ in range(4)]
    taken = await offer_on_every_class(env, env.a, short)
    dut._log.info(f"4-byte messages taken in cycles {taken}")
    if None in taken or len(set(taken)) != 1:
        env.fail(f"the four short messages were not taken in one cycle ({taken})")
    await env.cycles(50)
    ragged = [(env.message(env.rng, 10), 0x3FF) for _ in range(4)]
    taken = await offer_on_every_class(env, env.a, ragged)
    dut._log.info(f"10-byte messages taken in cycles {taken}")
    if None in taken or len(set(taken)) != 1:
        env.fail(f"the four ragged messages were not taken in one cycle ({taken})")
    await env.cycles(50)

    await env.traffic(env.a, 3)
    await env.traffic(env.b, 3)
    await env.drain(limit=20_000)
    a = await env.a.counters()
    dut._log.info(f"A INGRESS_DROPS {a['INGRESS_DROPS']}, INGRESS_ABORTS {a['INGRESS_ABORTS']}")
    expect_counter(env, "A", a, "INGRESS_DROPS", 4)
    expect_counter(env, "A", a, "INGRESS_ABORTS", 4)
    if "INGRESS" not in await env.a.irq_causes():
        env.fail("A's INGRESS cause is not set")
    dut._log.info(env.summary())
    env.check()


# A one-cycle reset with every input offered in the first cycle after it


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def meets_one_cycle_reset_first_cycle(dut):
    """A's rst_n is low at one clock edge while B sends. In the first cycle after rst_n rises a one-beat
    message is offered on every class of A and an APB write of TRAIN_TIMEOUT begins its setup phase.
    Every port of A is closed in that cycle and the next, the write completes in the fourth cycle
    after the edge and keeps its value, and each message is taken once and delivered once."""
    env = await start_pair(dut, seed=SEED + 307, max_cycles=80_000)
    env.a.gaps_allowed = env.b.gaps_allowed = 1
    side = env.a
    await env.traffic(env.a, 4)
    await env.traffic(env.b, 16)
    for source in side.sources:
        await source.wait()
    messages = [env.message(env.rng, 32) for _ in range(4)]

    # Cycle 0: rst_n low at its closing edge
    await FallingEdge(dut.clk)
    side.rst_n.value = 0
    env.in_reset[side.name] = True
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    side.rst_n.value = 1
    env.in_reset[side.name] = False

    # Cycle 1: every input offered
    for msg_class, message in enumerate(messages):
        bus = side.sources[msg_class].bus
        bus.tdata.value = int.from_bytes(message, "little")
        bus.tkeep.value = (1 << len(message)) - 1
        bus.tlast.value = 1
        bus.tvalid.value = 1
        side.queued[msg_class] += 1
    apb = side.apb.bus
    apb.psel.value = 1
    apb.penable.value = 0
    apb.pwrite.value = 1
    apb.paddr.value = REG_TRAIN_TIMEOUT
    apb.pwdata.value = TRAIN_TIMEOUT_CHANGED
    apb.pstrb.value = 0xF

    taken = [None] * 4
    ready_cycle = None
    for cycle in range(1, 40_000):
        if cycle <= RESET_DELAY:
            wrong = await open_ports(env, side)
            if wrong:
                env.fail(f"A drives {wrong} in cycle {cycle} of a one-cycle reset")
        else:
            await ReadOnly()
        if ready_cycle is None and int(apb.pready.value):
            ready_cycle = cycle
        for msg_class in range(4):
            bus = side.sources[msg_class].bus
            if taken[msg_class] is None and int(bus.tready.value) and int(bus.tvalid.value):
                taken[msg_class] = cycle
                side.sent[msg_class].append(messages[msg_class])
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        if cycle == 1:
            apb.penable.value = 1
        if ready_cycle is not None and apb.psel.value:
            apb.psel.value = 0
            apb.penable.value = 0
            apb.pwrite.value = 0
        for msg_class in range(4):
            if taken[msg_class] is not None:
                side.sources[msg_class].bus.tvalid.value = 0
        if None not in taken and ready_cycle is not None:
            break
    dut._log.info(f"write done in cycle {ready_cycle}, messages taken in cycles {taken}")
    if ready_cycle != 4:
        env.fail(f"APB write begun in cycle 1 of a one-cycle reset completed in cycle {ready_cycle}, expected 4")
    if None in taken:
        env.fail(f"messages offered in cycle 1 taken in cycles {taken}")
    timeout = await side.read(REG_TRAIN_TIMEOUT)
    if timeout != TRAIN_TIMEOUT_CHANGED:
        env.fail(f"TRAIN_TIMEOUT reads {timeout:#x} after the write, expected {TRAIN_TIMEOUT_CHANGED:#x}")
    ident = await side.read(REG_ID)
    if ident != ID_VALUE:
        env.fail(f"ID reads {ident:#x}")

    await env.wait_up_both(limit=40_000)
    await env.traffic(env.a, 2)
    await env.traffic(env.b, 2)
    await env.drain(limit=30_000)
    for msg_class, message in enumerate(messages):
        copies = env.b.delivered[msg_class].count(message)
        if copies != 1:
            env.fail(f"class {msg_class} message offered in cycle 1 delivered {copies} times")
    dut._log.info(env.summary())
    env.check()


# CTRL writes that combine a restart with a retrain or a disable


async def state_trace(env, side, cycles):
    """States of `side` over `cycles`, as (cycle offset, state name) at each change."""
    start = env.cycle
    trace = []
    while env.cycle - start < cycles:
        state = STATE_NAMES[(await side.status())["state"]]
        if not trace or trace[-1][1] != state:
            trace.append((env.cycle - start, state))
    return trace


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def meets_ctrl_combined(dut):
    """CTRL.RESTART with CTRL.RETRAIN in one write while up: the restart wins, A goes to lock without a
    retrain, counts one session end and no retrain, and leaves its RETRAIN cause clear. CTRL.RESTART with ENABLE cleared in one write,
    then CTRL.RESTART again while disabled: A stays disabled and ends no session until ENABLE is set
    again, which ends the session once. The link comes back each time and the new sessions deliver
    every message."""
    env = await start_pair(dut, seed=SEED + 308, max_cycles=150_000)
    env.a.gaps_allowed = env.b.gaps_allowed = 3

    async def counts(label):
        a = await env.a.counters()
        dut._log.info(f"{label}: A SESSION_ENDS {a['SESSION_ENDS']} RETRAINS {a['RETRAINS']}")
        return a["SESSION_ENDS"], a["RETRAINS"]

    def expect_path(label, path, expected):
        states = [state for _, state in path]
        dut._log.info(f"{label}: A states {path}")
        if states[: len(expected)] != expected:
            env.fail(f"{label}: A passed {states}, expected {expected} first")

    await env.traffic(env.a, 10)
    await env.traffic(env.b, 10)
    await env.cycles(500)
    await env.a.write(REG_CTRL, CTRL_RESTART | 0x4)
    expect_path("RESTART and RETRAIN while up", await state_trace(env, env.a, 3000), ["lock", "exchange"])
    await env.wait_up_both(limit=40_000)
    await env.drain(limit=40_000)
    if await counts("after RESTART and RETRAIN") != (1, 0):
        env.fail("RESTART with RETRAIN: A must count one session end and no retrain")
    if "RETRAIN" in await env.a.irq_causes():
        env.fail("RESTART with RETRAIN: A set its RETRAIN cause")

    await env.traffic(env.a, 10)
    await env.traffic(env.b, 10)
    await env.cycles(500)
    await env.a.write(REG_CTRL, CTRL_RESTART & ~1)
    expect_path("RESTART with ENABLE cleared", await state_trace(env, env.a, 3000), ["disabled"])
    await env.a.write(REG_CTRL, CTRL_RESTART & ~1)
    path = await state_trace(env, env.a, 3000)
    expect_path("RESTART while disabled", path, ["disabled"])
    if len(path) != 1:
        env.fail("A left the disabled state on a RESTART with ENABLE clear")
    if (await counts("while disabled"))[0] != 1:
        env.fail("A ended its session while disabled")
    await env.a.write(REG_CTRL, CTRL_RUN)
    await env.wait_up_both(limit=40_000)
    await env.traffic(env.a, 3)
    await env.traffic(env.b, 3)
    await env.drain(limit=40_000)
    if await counts("after ENABLE set") != (2, 0):
        env.fail("setting ENABLE again must end the session once, with no retrain")
    dut._log.info(env.summary())
    env.check()

# CTRL.RESTART while the link trains


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def meets_restart_in_lock(dut):
    """Every block is broken both ways, so both sides stay in lock with no session. CTRL.RESTART on A in
    lock leaves A in lock, and once the blocks are healed the link comes up and carries traffic.
    Neither side had a session, so neither counts a session end."""
    env = Env(dut, mode="pair", seed=SEED + 310)
    for lane in range(4):
        env.ab.corrupt_blocks(lane)
        env.ba.corrupt_blocks(lane)
    await env.start(max_cycles=80_000)
    await env.cycles(3000)
    state = (await env.a.status())["state"]
    if state != STATE_LOCK:
        env.fail(f"A in {STATE_NAMES[state]} with no good block, expected lock")
    await env.a.write(REG_CTRL, CTRL_RESTART)
    await env.cycles(100)
    state = (await env.a.status())["state"]
    if state != STATE_LOCK:
        env.fail(f"A in {STATE_NAMES[state]} after CTRL.RESTART in lock, expected lock")
    for lane in range(4):
        env.ab.heal_blocks(lane)
        env.ba.heal_blocks(lane)
    await env.wait_up_both(limit=40_000)
    await env.traffic(env.a, 3)
    await env.traffic(env.b, 3)
    await env.drain(limit=30_000)
    ends = [await session_ends(side) for side in (env.a, env.b)]
    dut._log.info(f"session ends after a restart in lock with no session: A {ends[0]} B {ends[1]}")
    if ends != [0, 0]:
        env.fail(f"session ends A {ends[0]} B {ends[1]} after a restart with no session, expected none")
    env.check()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def meets_restart_in_retrain(dut):
    """CTRL.RESTART on A in the retrain state that a CTRL.RETRAIN under traffic started, where the
    confirmed session is kept. The restart ends the session at both sides once, B sets FAR_RESET,
    every message in a flit that the far end acknowledged is delivered, every loss is counted, and
    the new session delivers every message once."""
    env = await start_pair(dut, seed=SEED + 309, max_cycles=80_000)
    env.a.gaps_allowed = env.b.gaps_allowed = 1
    trackers = (MessageTracker(env, env.a), MessageTracker(env, env.b))
    commits_ab = CommitMarks()
    commits_ba = CommitMarks()
    env.mon_ab.policies.append(commits_ab)
    env.mon_ba.policies.append(commits_ba)
    await env.traffic(env.a, 20)
    await env.traffic(env.b, 20)
    await env.cycles(600)
    await env.a.write(REG_CTRL, CTRL_RETRAIN)
    await wait_state(env, env.a, (STATE_RETRAIN,), 200, "A in retrain", step=1)
    floor_ab = commits_ab.acknowledged(env.mon_ab)
    floor_ba = commits_ba.acknowledged(env.mon_ba)
    await env.cycles(200)
    await env.a.write(REG_CTRL, CTRL_RESTART)
    after_restart = [
        await marks_after_session_end(env, side, tracker, 0) for side, tracker in zip((env.a, env.b), trackers)
    ]
    await env.wait_up_both(limit=40_000)
    await env.traffic(env.a, 4)
    await env.traffic(env.b, 4)
    await env.drain(limit=60_000)
    a = await env.a.counters()
    b = await env.b.counters()
    dut._log.info(f"A counters {a}")
    dut._log.info(f"B counters {b}")
    expect_counter(env, "A", a, "SESSION_ENDS", 1)
    expect_counter(env, "B", b, "SESSION_ENDS", 1)
    expect_counter(env, "A", a, "RETRAINS", 1)
    if "FAR_RESET" not in await env.b.irq_causes():
        env.fail("B's FAR_RESET cause is not set after A's restart in retrain")
    env.check_tail_delivered(env.a, after_restart[0], "after the restart")
    env.check_tail_delivered(env.b, after_restart[1], "after the restart")
    check_acknowledged_delivered(env, env.a, floor_ab, "before the restart")
    check_acknowledged_delivered(env, env.b, floor_ba, "before the restart")
    check_losses_counted(env, env.a, a, "at its restart")
    check_losses_counted(env, env.b, b, "at its session end")
    dut._log.info(f"lost A->B {env.a.skipped}, B->A {env.b.skipped}; {env.summary()}")
    env.check()

# A fatal error near CTRL.RESTART

REG_IRQ_STATUS = 0x014
REG_IRQ_ENABLE = 0x018
REG_FATAL_CAUSE = 0x01C
CAUSE_FATAL = 1 << 4
FATAL_MALFORMED = 1 << 1


async def watch_rises(env, signal, rises):
    dut = env.dut
    previous = 0
    while True:
        await FallingEdge(dut.clk)
        await Timer(1, "ps")
        value = int(signal.value)
        if value and not previous:
            rises.append(env.cycle)
        previous = value


async def forge_one(env, first_seq):
    """Forge the next A->B payload flit from `first_seq` on with a reserved record, and return the
    cycle in which its last word left A."""
    forger = ReservedRecordForger(first_seq=first_seq)
    sent = []
    env.mon_ab.policies.append(forger)
    env.mon_ab.policies.append(lambda monitor, info: sent.append(env.cycle) if forger.done is not None and not sent else None)
    await env.traffic(env.a, 12, sizes=(8, 256))
    await wait_for(env, lambda: bool(sent), 20_000, "a flit to forge")
    return sent[0]


async def restart_at(env, side, cycle):
    """CTRL.RESTART on `side` with its first access cycle at `cycle`, driven by hand."""
    dut = env.dut
    bus = side.apb.bus
    while True:
        await FallingEdge(dut.clk)
        await Timer(1, "ps")
        if env.cycle >= cycle - 1:
            break
    bus.psel.value = 1
    bus.penable.value = 0
    bus.pwrite.value = 1
    bus.paddr.value = REG_CTRL
    bus.pwdata.value = CTRL_RESTART
    bus.pstrb.value = 0xF
    await FallingEdge(dut.clk)
    bus.penable.value = 1
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    bus.psel.value = 0
    bus.penable.value = 0
    bus.pwrite.value = 0


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def meets_fatal_at_restart(dut):
    """A forged reserved record fails B with MALFORMED. A first flit alone gives the cycles from the
    forged flit leaving A to B's irq (FATAL enabled). In later rounds CTRL.RESTART is written to B
    with its first access cycle 7 or 5 cycles before that irq cycle. By the latencies of the
    interface (one register stage into the registers unit, a pulse in the ready cycle) and of the
    specification (the link manager registers its alarms and takes the restart from the registers'
    flops), 4 cycles before is the restart meeting the fatal error in the link manager's cycle, and
    more is a fatal error while the restart is pending. The forged flit takes 58 or 59 cycles, so
    offset 5 lands on 4 or 5. In those rounds the restart wins: B never enters failed, so its
    FATAL cause stays clear, FATAL_CAUSE shows MALFORMED and then zero, and the link comes back with
    one session end. Offset 3 comes after the error: B fails first, and the restart already written
    takes it out of failed."""
    env = await start_pair(dut, seed=SEED + 311, max_cycles=250_000)
    env.a.gaps_allowed = env.b.gaps_allowed = 10
    await env.b.write(REG_IRQ_ENABLE, CAUSE_FATAL)
    rises = []
    cocotb.start_soon(watch_rises(env, dut.b_irq, rises))

    sent = await forge_one(env, 12)
    await wait_for(env, lambda: bool(rises), 2_000, "B's irq")
    latency = rises[-1] - sent
    cause = await env.b.read(REG_FATAL_CAUSE)
    dut._log.info(f"calibration: irq {latency} cycles after the forged flit left A, FATAL_CAUSE {cause:#x}")
    if cause != FATAL_MALFORMED:
        env.fail(f"calibration: B FATAL_CAUSE {cause:#x}, expected MALFORMED")
    await env.b.write(REG_CTRL, CTRL_RESTART)
    await env.wait_up_both(limit=40_000)
    await env.b.write(REG_IRQ_STATUS, 0x7FF)

    for offset in (-7, -5, -5, -3):
        ends = await session_ends(env.b)
        sent = await forge_one(env, 12)
        rises.clear()
        await restart_at(env, env.b, sent + latency + offset)
        causes = [await env.b.read(REG_FATAL_CAUSE) for _ in range(30)]
        await env.cycles(300)
        irq_status = await env.b.read(REG_IRQ_STATUS)
        label = f"restart {-offset} cycles before the irq"
        dut._log.info(
            f"{label}: irq at {[r - sent - latency for r in rises]}, FATAL_CAUSE reads {sorted(set(causes))}, "
            f"IRQ_STATUS {irq_status:#x}"
        )
        if FATAL_MALFORMED not in causes:
            env.fail(f"{label}: FATAL_CAUSE never showed MALFORMED, so the error did not meet the restart")
        if offset <= -5 and irq_status & CAUSE_FATAL:
            env.fail(f"{label}: B entered failed, so the fatal error won over the restart")
        if offset > -4 and not irq_status & CAUSE_FATAL:
            env.fail(f"{label}: B did not enter failed, so the sweep did not reach past the meeting cycle")
        await env.wait_up_both(limit=40_000)
        cause = await env.b.read(REG_FATAL_CAUSE)
        if cause:
            env.fail(f"{label}: B FATAL_CAUSE {cause:#x} once up again, expected 0")
        now = await session_ends(env.b)
        if now != ends + 1:
            env.fail(f"{label}: B counted {now - ends} session ends, expected 1")
        await env.b.write(REG_IRQ_STATUS, 0x7FF)

    await env.traffic(env.a, 3)
    await env.traffic(env.b, 3)
    await env.drain(limit=40_000)
    dut._log.info(env.summary())
    env.check()

# CTRL.LANES written while the side is in lock


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def meets_lanes_in_lock(dut):
    """Every block from B is broken, so A stays in lock. CTRL.LANES is set to 0x3 on A during that
    lock, and then the blocks are healed. The lock in progress is not the next lock, so it keeps
    the lanes it started with and the link comes up at x4."""
    env = Env(dut, mode="pair", seed=SEED + 312)
    for lane in range(4):
        env.ba.corrupt_blocks(lane)
    await env.start(max_cycles=80_000)
    await env.cycles(2000)
    state = (await env.a.status())["state"]
    if state != STATE_LOCK:
        env.fail(f"A in {STATE_NAMES[state]} with no good block, expected lock")
    await env.a.write(REG_CTRL, CTRL_LANES_01)
    await env.cycles(100)
    for lane in range(4):
        env.ba.heal_blocks(lane)
    await env.wait_up_both(limit=40_000)
    for side in (env.a, env.b):
        state, tx_width, rx_width, tx_map, rx_map = await widths_and_maps(side)
        dut._log.info(f"{side.name} up with LANES 0x3 written in lock: x{tx_width}/x{rx_width}, maps {tx_map} {rx_map}")
        if (tx_width, rx_width) != (4, 4):
            env.fail(f"{side.name} at tx x{tx_width} rx x{rx_width} after LANES changed in lock, expected x4")
    await env.traffic(env.a, 3)
    await env.traffic(env.b, 3)
    await env.drain(limit=30_000)
    env.check()

# rst_n while an output message is partly taken


async def raw_beats(env, side, msg_class, beats):
    """Every handshake on one output of `side`, as (cycle, data, keep, last), across resets."""
    dut = env.dut
    bus = side.sinks[msg_class].bus
    while True:
        await RisingEdge(dut.clk)
        if int(bus.tvalid.value) and int(bus.tready.value):
            beats.append((env.cycle, bus.tdata.value.to_unsigned(), int(bus.tkeep.value), int(bus.tlast.value)))


def frames_from(beats):
    """Messages assembled from raw beats, each with its bytes and the cycle of its first beat."""
    frames = []
    data = b""
    first = None
    for cycle, word, keep, last in beats:
        first = cycle if first is None else first
        raw = word.to_bytes(32, "little")
        data += bytes(raw[index] for index in range(32) if keep >> index & 1)
        if last:
            frames.append((first, data))
            data = b""
            first = None
    return frames, data


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def meets_reset_mid_output(dut):
    """B's class 0 output is read slowly while A sends 512-byte messages on it. B is reset for one
    cycle once three beats of a message have been taken. That message never shows TLAST, no beat
    is taken while B's ports are closed, and after the reset the output starts with a whole message
    that A sent, and every later message is whole."""
    env = await start_pair(dut, seed=SEED + 313, max_cycles=80_000)
    env.a.gaps_allowed = env.b.gaps_allowed = 1
    rng = env.rng
    env.b.sinks[0].set_pause_generator(iter(lambda: 1 if rng.random() < 0.8 else 0, None))
    beats = []
    cocotb.start_soon(raw_beats(env, env.b, 0, beats))
    await env.traffic(env.a, 12, sizes=(512,), classes=(0,))

    def partly_taken():
        count = 0
        for _, _, _, last in beats:
            count = 0 if last else count + 1
        return count >= 3

    await wait_for(env, partly_taken, 20_000, "three beats of a message at B's class 0 output")
    reset_cycle = env.cycle
    before = len(beats)
    await env.reset(env.b, cycles=1)
    env.b.sinks[0].clear_pause_generator()
    env.b.sinks[0].pause = False
    await env.wait_up_both(limit=40_000)
    await env.traffic(env.a, 3, sizes=(512,), classes=(0,))
    await env.drain(limit=40_000)

    cut_frames, cut = frames_from(beats[:before])
    during = [cycle for cycle, _, _, _ in beats[before:] if cycle <= reset_cycle + 1 + RESET_DELAY]
    frames, left = frames_from(beats[before:])
    dut._log.info(
        f"reset with {len(cut) // 32} beats of a message taken; {len(frames)} whole messages after it, "
        f"first taken {frames[0][0] - reset_cycle if frames else None} cycles after the reset"
    )
    if not cut:
        env.fail("no message was partly taken when B was reset")
    if during:
        env.fail(f"beats taken at B's class 0 output in cycles {during} of the reset")
    sent = env.a.sent[0]
    for index, (first, data) in enumerate(frames):
        if data not in sent:
            env.fail(f"message {index} after the reset ({len(data)} bytes, from cycle {first}) is not a message A sent")
            break
    if left:
        env.fail(f"{len(left)} bytes after the reset without TLAST")
    dut._log.info(env.summary())
    env.check()

# pytest entry points

MEET_TESTS = [
    "meets_restart_twice",
    "meets_message_after_restart",
    "meets_retrain_not_up",
    "meets_lanes_while_up",
    "meets_train_timeout_lowered",
    "meets_ingress_every_class",
    "meets_one_cycle_reset_first_cycle",
    "meets_ctrl_combined",
    "meets_restart_in_lock",
    "meets_restart_in_retrain",
    "meets_fatal_at_restart",
    "meets_lanes_in_lock",
    "meets_reset_mid_output",
]


@pytest.mark.parametrize("testcase", MEET_TESTS)
def test_meets(testcase):
    from test_top import PAIR_SOURCES, run_top

    run_top("top_pair", "um_pair_tb", PAIR_SOURCES, testcase, test_module="test_meets")
