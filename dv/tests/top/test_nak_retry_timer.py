"""NAK retry timer after a go-back NAK, seen at the lanes."""

import sys
from pathlib import Path

import cocotb

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import modelpath  # noqa: E402,F401

from channel import forge_link_control  # noqa: E402
from env import REG_REPLAY_TIMER, TestFailure  # noqa: E402
from model.flit import KIND_ACK, KIND_GOBACK, KIND_NAK, TYPE_IDLE, TYPE_PAYLOAD  # noqa: E402
from model.replay import at_or_after, seq_add  # noqa: E402
from test_top import SEED, FlitCorrupter, pair_up  # noqa: E402

# REPLAY_TIMER.NAK at reset (interface, Registers)
NAK_TIMER = 512
# A's oldest unacknowledged flit is kept here, so with 64 flits outstanding A sends no flit after
# FIRST_HELD + 63. B loses LOST, and LOST + 32 is the last flit, the first that overflows B's
# 32-flit hold buffer.
FIRST_HELD = 64
LOST = FIRST_HELD + 64 - 32 - 1
LAST = seq_add(LOST, 32)
# A NAK raised by the timer waits for the next flit boundary, as the go-back did. An alignment block
# between the two moves the boundaries one cycle later, so the NAK can leave up to 7 cycles earlier
# against the go-back's slot. We allow it to leave up to three flit times late.
EARLY_MARGIN = 7
LATE_MARGIN = 24
# A's replay timer, kept out of the way while A's oldest flit is held
REPLAY_TIMER_HELD = (NAK_TIMER << 16) | 0xFFFF


class SetupError(TestFailure):
    pass


class AckHolder:
    """Logs the link control of every B->A idle and payload flit as it leaves B's lanes and, while
    active, rewrites it on the channel into an ACK of FIRST_HELD - 1 once B acknowledges that far,
    NAKs and go-back NAKs included, so A frees nothing from FIRST_HELD on and never replays."""

    def __init__(self):
        self.active = True
        self.log = []  # (cycle of the first lane word, kind, number)
        self.rewritten = 0

    def __call__(self, monitor, info):
        parsed = info["parsed"]
        if parsed.flit_type not in (TYPE_IDLE, TYPE_PAYLOAD):
            return
        control = parsed.link_control
        self.log.append((info["cycles"][0], control.kind, control.seq))
        if not self.active:
            return
        hold = seq_add(FIRST_HELD, -1)
        if control.kind == KIND_ACK and not at_or_after(control.seq, hold):
            return
        if control.kind == KIND_ACK and control.seq == hold:
            return
        forge_link_control(monitor, info, KIND_ACK, hold)
        self.rewritten += 1


async def feed(env, side, size, depth, running):
    while running[0]:
        for msg_class in range(4):
            while side.sources[msg_class].count() < depth:
                env.send(side, msg_class, env.rng.randbytes(size))
        await env.cycles(16)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def nak_retry_after_goback(dut):
    """At x4 B loses A->B flit LOST and receives the 32 flits after it, so the last of them overflows the
    hold buffer and B sends a go-back NAK for LOST. A is kept from replaying (its ACKs and NAKs are
    rewritten on the channel) and has nothing else to send, so B receives only idle flits and LOST
    stays missing. The NAK retry timer restarts on the go-back, so the next NAK of LOST may leave B's
    lanes no sooner than REPLAY_TIMER.NAK after the go-back NAK (less the slot shift of an alignment
    block) and no later than three flit times after that. The link then recovers and every message
    arrives."""
    env = await pair_up(dut, seed=SEED + 700, max_cycles=80_000)
    status = await env.b.status()
    if (status["rx_width"], status["tx_width"]) != (4, 4):
        raise SetupError(f"setup: B is up at rx x{status['rx_width']} tx x{status['tx_width']}, not x4")
    await env.a.write(REG_REPLAY_TIMER, REPLAY_TIMER_HELD)

    holder = AckHolder()
    env.mon_ba.policies.append(holder)
    loser = FlitCorrupter(seq=LOST)
    env.mon_ab.policies.append(loser)
    running = [True]
    cocotb.start_soon(feed(env, env.a, 256, 4, running))

    # the go-back NAK for LOST leaves B
    start = env.cycle
    while not any(kind == KIND_GOBACK and seq == LOST for _, kind, seq in holder.log):
        if env.cycle - start > 20_000:
            raise SetupError(
                f"setup: no go-back NAK of {LOST} within 20,000 cycles (A sent up to {env.mon_ab.next_seq - 1}, "
                f"flit {LOST} lost {len(loser.hits)} times)"
            )
        await env.cycles(8)
    goback = next(cycle for cycle, kind, seq in holder.log if kind == KIND_GOBACK and seq == LOST)
    running[0] = False
    await env.cycles(NAK_TIMER + 2 * LATE_MARGIN)

    # B's own view: one overflow at least, and nothing but idle flits after LAST
    counters = await env.b.counters()
    if not counters["HOLD_OVERFLOWS"]:
        raise SetupError("setup: B counts no hold buffer overflow")
    if env.mon_ab.next_seq != seq_add(LAST, 1) or env.mon_ab.counts["replayed"]:
        raise SetupError(
            f"setup: A sent new flits up to {env.mon_ab.next_seq - 1} and {env.mon_ab.counts['replayed']} "
            f"replays, expected up to {LAST} and none"
        )

    naks = [cycle - goback for cycle, kind, seq in holder.log if kind == KIND_NAK and seq == LOST and cycle > goback]
    gobacks = [cycle - goback for cycle, kind, seq in holder.log if kind == KIND_GOBACK and seq == LOST]
    dut._log.info(
        f"flit {LOST} lost, go-back NAK of {LOST} at cycle {goback}, later NAKs of {LOST} after "
        f"{naks} cycles, go-back NAKs at {gobacks}"
    )
    if naks and naks[0] < NAK_TIMER - EARLY_MARGIN:
        env.fail(
            f"B sent a NAK of {LOST} {naks[0]} cycles after its go-back NAK of {LOST}, before the "
            f"NAK retry timer of {NAK_TIMER} cycles"
        )
    elif not naks or naks[0] > NAK_TIMER + LATE_MARGIN:
        env.fail(f"B sent no NAK of {LOST} within {NAK_TIMER + LATE_MARGIN} cycles of its go-back NAK")
    if len(gobacks) != 1:
        env.fail(f"B sent {len(gobacks)} go-back NAKs of {LOST}, expected one for its E")

    # recovery: A sees B's link control again and replays
    holder.active = False
    await env.drain(limit=30_000)
    dut._log.info(f"{holder.rewritten} B->A flits rewritten; {env.summary()}")
    env.check()


def test_nak_retry_after_goback():
    from test_top import PAIR_SOURCES, run_top

    run_top("top_pair", "um_pair_tb", PAIR_SOURCES, "nak_retry_after_goback", test_module="test_nak_retry_timer")
