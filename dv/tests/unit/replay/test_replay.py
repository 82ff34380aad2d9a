"""Retry buffer and replay controller against a Python transmitter model and sequencer model."""

import fcntl
import os
import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from cocotb_run import build_root, run
from replay_model import ACK, GOBACK, LINK_UP_STATE, NAK, TxModel, stored_beats

WATCHDOG_US = 4000
TRACE = bool(os.environ.get("UM_REPLAY_TRACE"))
WIDTH_X1, WIDTH_X2, WIDTH_X4 = 1, 2, 3
ROUND_TRIP = {WIDTH_X4: 160, WIDTH_X2: 208, WIDTH_X1: 304}
LINK_RETRAIN_STATE = 5


def param(dut, name, default):
    try:
        return int(getattr(dut, name).value)
    except (AttributeError, ValueError, TypeError):
        return default


class Env:
    """Drives the DUT once per cycle at the falling edge and steps the model with the same inputs.

    Outputs of the DUT are registered, so they are read before this cycle's inputs are set.
    Events come out one cycle after their cause and are compared with the model's events of the
    previous cycle.
    """

    def __init__(self, dut, seed, seq_bits=10, depth=64, beats=8):
        self.dut = dut
        self.rng = random.Random(seed)
        self.seq_bits = seq_bits
        self.depth = depth
        self.beats = beats
        self.model = TxModel(seq_bits, depth)
        self.width = WIDTH_X4
        self.timeout = 1024
        self.limit = 8
        self.link_state = LINK_UP_STATE
        self.cycle = 0
        # sequencer model
        self.write_beats = None  # beats of the flit being written
        self.write_index = 0
        self.write_seq = None
        self.write_rate = 0.5
        self.write_gap = 0.0
        self.written = {}
        self.stream = None  # (seq, beats so far)
        self.start_rate = 0.7
        self.ready_pattern = "x4"
        self.ready_phase = 0
        # receiver model
        self.lc_rate = 0.15
        self.ack_share = 0.6
        self.nak_share = 0.3
        self.wild_share = 0.05
        self.queued_lc = []
        self.queued_cmd = []
        # checks
        self.expected_events = None
        self.quiet_cycles = 0
        self.stats = {"replays": 0, "selective": 0, "goback_flits": 0, "writes": 0, "acks": 0,
                      "ignored": 0, "protocol": 0, "escalations": 0, "timeouts": 0,
                      "full_cycles": 0, "busy_full": 0, "gobacks": 0}
        self.freed_ok = 0  # highest A the receiver side has allowed, as a count of flits
        self.starts = []  # (seq, "goback" or "selective") of every replay start
        self.start_cycles = []  # (cycle, seq) of every replay start
        self.last_beats = []  # (cycle, seq) of every replay's last beat taken
        self.event_cycles = {}  # event name -> cycles in which the DUT shows it
        # With a pace, the sequencer model decides only at flit boundaries, as the sequencer does:
        # the shown replay, else a new flit if not full, else an idle flit
        self.pace = None
        self.pace_origin = 0
        self.decisions = []  # (cycle, "replay", "new" or "idle", number, go-back running)

    # setup
    async def start(self, reset_cycles=3):
        # reset is applied before the clock's first edge, because the state starts random
        self.dut.rst_n.value = 0
        self.drive_idle()
        await Timer(1, unit="ns")
        global_clock(self.dut)
        for _ in range(reset_cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model.reset()

    def drive_idle(self):
        dut = self.dut
        for name in ("write_valid", "write_first", "write_last", "replay_start", "replay_beat_ready",
                     "lc_valid", "link_up", "retrain", "session_end"):
            getattr(dut, name).value = 0
        dut.write_data.value = 0
        dut.lc_kind.value = 0
        dut.lc_seq.value = 0
        dut.far_expected_seq.value = 0
        dut.link_state.value = self.link_state
        dut.tx_width.value = self.width
        dut.replay_timeout.value = self.timeout
        dut.round_trip_x4.value = ROUND_TRIP[WIDTH_X4]
        dut.round_trip_x2.value = ROUND_TRIP[WIDTH_X2]
        dut.round_trip_x1.value = ROUND_TRIP[WIDTH_X1]
        dut.escalation_limit.value = self.limit

    def round_trip(self):
        return ROUND_TRIP[self.width]

    def mask(self, x):
        return x % (1 << self.seq_bits)

    # receiver side
    def random_lc(self):
        m = self.model
        o = m.outstanding()
        r = self.rng.random()
        if r < self.wild_share:
            return (self.rng.choice((ACK, NAK, GOBACK)), self.rng.randrange(1 << self.seq_bits))
        r = self.rng.random()
        if r < self.ack_share:
            if o == 0 or self.rng.random() < 0.2:
                return (ACK, m.A - 1)
            return (ACK, m.A + self.rng.randrange(min(o, 6)))
        if r < self.ack_share + self.nak_share:
            span = max(o, 1) + 2
            return (NAK, m.A + self.rng.randrange(span))
        if o == 0:
            return (GOBACK, m.A)
        return (GOBACK, m.A + self.rng.randrange(min(o, 4)))

    # one cycle
    async def tick(self, lc=None, command=None):
        dut = self.dut
        await FallingEdge(dut.clk)
        m = self.model

        # outputs of the previous edge
        next_seq = int(dut.next_seq.value)
        outstanding = int(dut.outstanding.value)
        full = int(dut.full.value)
        pending = int(dut.replay_pending.value)
        # the sequencer sees the offer once the retry buffer has read its first word
        offered = int(dut.u_dut.replay_pending.value)
        assert offered or not pending, f"cycle {self.cycle}: offer shown that the controller does not make"
        offer = int(dut.replay_seq.value)
        beat_valid = int(dut.replay_beat_valid.value)
        assert next_seq == m.N, f"cycle {self.cycle}: N {next_seq} != model {m.N}"
        assert outstanding == m.outstanding(), \
            f"cycle {self.cycle}: outstanding {outstanding} != model {m.outstanding()}"
        assert outstanding <= self.depth
        if outstanding == self.depth:
            assert full, "full low with the window at its depth"
            self.stats["full_cycles"] += 1
        elif full:
            self.stats["busy_full"] += 1
        self.check_events()
        self.check_offer(offered, offer)

        # replay stream
        beat_take = False
        stream_ends = False
        if self.stream is not None:
            ready = self.ready()
            assert beat_valid, f"cycle {self.cycle}: replay beat missing inside a stream"
            dut.replay_beat_ready.value = int(ready)
            if ready:
                beat_take = True
                seq, beats = self.stream
                beats.append(int(dut.replay_beat_data.value))
                last = int(dut.replay_beat_last.value)
                assert last == (len(beats) == self.beats), "replay last flag misplaced"
                if last:
                    stream_ends = True
                    self.last_beats.append((self.cycle, seq))
                    self.check_stream(seq, beats)
        else:
            dut.replay_beat_ready.value = int(self.rng.random() < 0.5)
            assert not beat_valid, "replay beat outside a stream"

        boundary = self.pace is None or (self.cycle - self.pace_origin) % self.pace == 0
        if self.pace is not None and boundary:
            assert self.stream is None or stream_ends, f"cycle {self.cycle}: stream runs past a flit boundary"
            assert self.write_beats is None, f"cycle {self.cycle}: write runs past a flit boundary"
        start = None
        if (pending and boundary and (self.stream is None or stream_ends)
                and self.rng.random() < self.start_rate):
            start = offer
        if stream_ends:
            self.stream = None
        dut.replay_start.value = int(start is not None)
        if start is not None:
            self.stream = (start, [])
            self.ready_phase = 0
            self.stats["replays"] += 1
            self.start_cycles.append((self.cycle, start))

        # sequencer writes
        write_first = write_last = False
        if (self.write_beats is None and not full and boundary and (self.pace is None or start is None)
                and self.rng.random() < self.write_rate):
            self.write_seq = next_seq
            self.write_beats = [self.rng.getrandbits(256) for _ in range(self.beats)]
            self.write_beats[0] = (self.write_beats[0] & ~0x3FF) | next_seq
            self.write_index = 0
        if self.write_beats is not None and (self.write_index == 0 or self.rng.random() >= self.write_gap):
            index = self.write_index
            write_first = index == 0
            write_last = index == self.beats - 1
            dut.write_valid.value = 1
            dut.write_first.value = int(write_first)
            dut.write_last.value = int(write_last)
            dut.write_data.value = self.write_beats[index]
            self.write_index += 1
            if write_last:
                self.written[self.write_seq] = stored_beats(self.write_beats)
                self.write_beats = None
                self.stats["writes"] += 1
        else:
            dut.write_valid.value = 0
            dut.write_first.value = 0
            dut.write_last.value = 0

        # link control and commands
        if lc is None and self.queued_lc:
            lc = self.queued_lc.pop(0)
        if lc is None and self.rng.random() < self.lc_rate:
            lc = self.random_lc()
        if lc is not None and lc == "none":
            lc = None
        if lc is not None:
            lc = (lc[0], self.mask(lc[1]))
            dut.lc_valid.value = 1
            dut.lc_kind.value = lc[0]
            dut.lc_seq.value = lc[1]
            if lc[0] == ACK:
                self.stats["acks"] += 1
        else:
            dut.lc_valid.value = 0
        if command is None and self.queued_cmd:
            command = self.queued_cmd.pop(0)
        link_up = None
        retrain = session_end = False
        dut.link_up.value = 0
        dut.retrain.value = 0
        dut.session_end.value = 0
        if command is not None:
            if command[0] == "link_up":
                link_up = self.mask(command[1])
                dut.link_up.value = 1
                dut.far_expected_seq.value = link_up
            elif command[0] == "retrain":
                retrain = True
                dut.retrain.value = 1
            elif command[0] == "session_end":
                session_end = True
                dut.session_end.value = 1
        dut.link_state.value = self.link_state
        dut.tx_width.value = self.width
        dut.replay_timeout.value = self.timeout
        dut.escalation_limit.value = self.limit

        if self.pace is not None and boundary:
            if start is not None:
                decision = ("replay", start)
            elif write_first:
                decision = ("new", next_seq)
            else:
                decision = ("idle", None)
            self.decisions.append((self.cycle, *decision, m.gb_active))
        events = m.step(lc=lc, link_up=link_up, retrain=retrain, session_end=session_end,
                        link_is_up=self.link_state == LINK_UP_STATE, start=start,
                        last_taken=stream_ends, write_first=write_first, write_last=write_last,
                        timeout=self.timeout, limit=self.limit, round_trip=self.round_trip())
        if events["start_kind"] == "goback":
            self.stats["goback_flits"] += 1
        if start is not None:
            self.starts.append((start, events["start_kind"]))
        self.expected_events = events
        if TRACE:
            dut._log.info(f"cycle {self.cycle} lc {lc} cmd {command} start {start} wf {write_first} "
                          f"wl {write_last} pend {pending}/{offer} A {m.A} N {m.N} gb {m.gb_active}/"
                          f"{m.gb_next} q {sorted(m.queue)} ev {events}")
        self.last_activity = (lc is not None or command is not None or start is not None
                              or events["timeout"] or events["goback"])
        self.cycle += 1
        return events

    def ready(self):
        self.ready_phase += 1
        if self.ready_pattern == "x4":
            return True
        if self.ready_pattern == "x2":
            return self.ready_phase % 2 == 0
        if self.ready_pattern == "x1":
            return self.ready_phase % 4 == 0
        if self.ready_pattern == "stalled":
            return False
        return self.rng.random() < 0.6

    def check_events(self):
        dut = self.dut
        assert int(dut.event_other.value) == 0, "foreign event field driven"
        assert int(dut.escalate.value) == int(dut.event_escalation.value)
        got = {
            "selective": int(dut.event_selective.value),
            "goback": int(dut.event_goback.value),
            "timeout": int(dut.event_timeout.value),
            "escalation": int(dut.event_escalation.value),
            "ignored": int(dut.event_ignored.value),
            "protocol": int(dut.event_protocol_error.value),
            "discarded": int(dut.event_discarded.value),
        }
        exp = self.expected_events
        if exp is None:
            assert not any(got.values()), f"events {got} right after reset"
            return
        for key, value in got.items():
            assert value == exp[key], f"cycle {self.cycle}: event {key} {value} != model {exp[key]}"
            if value:
                self.event_cycles.setdefault(key, []).append(self.cycle)
        self.stats["ignored"] += got["ignored"]
        self.stats["protocol"] += got["protocol"]
        self.stats["escalations"] += got["escalation"]
        self.stats["timeouts"] += got["timeout"]
        self.stats["selective"] += got["selective"]
        self.stats["gobacks"] += got["goback"]

    def check_offer(self, pending, offer):
        m = self.model
        want = m.offerable()
        if pending:
            assert m.in_window(offer), f"cycle {self.cycle}: offer {offer} outside A {m.A} N {m.N}"
            if m.gb_active:
                assert offer == m.gb_next, f"cycle {self.cycle}: offer {offer} != go-back {m.gb_next}"
            else:
                assert offer in m.queue, f"cycle {self.cycle}: offer {offer} not queued {m.queue}"
            self.quiet_cycles = 0
        elif want is not None:
            self.quiet_cycles = 0 if getattr(self, "last_activity", True) else self.quiet_cycles + 1
            assert self.quiet_cycles <= 1, f"cycle {self.cycle}: no offer while {want} is due"

    def check_stream(self, seq, beats):
        assert seq in self.written, f"replay of {seq} that was never written"
        assert beats == self.written[seq], f"replayed flit {seq} differs from what was written"

    async def run(self, cycles):
        for _ in range(cycles):
            await self.tick()

    async def drain(self, cycles=400):
        """Stop new traffic and let every stream and write finish."""
        self.write_rate = 0.0
        self.lc_rate = 0.0
        for _ in range(cycles):
            await self.tick()
            if self.stream is None and self.write_beats is None:
                break
        await self.tick()
        await self.tick()

    async def ack_all(self):
        await self.tick(lc=(ACK, self.model.N - 1) if self.model.outstanding() else "none")

    async def reset(self, cycles=3):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.drive_idle()
        for _ in range(cycles - 1):
            await FallingEdge(dut.clk)
        # released here: the next tick is the first cycle after reset
        dut.rst_n.value = 1
        self.model.reset()
        self.stream = None
        self.write_beats = None
        self.expected_events = None
        self.written = {}
        self.queued_lc = []
        self.queued_cmd = []

    def report(self):
        self.dut._log.info(f"cycle {self.cycle} stats {self.stats}")


CLOCK = {}


def global_clock(dut):
    if "clock" not in CLOCK:
        CLOCK["clock"] = Clock(dut.clk, 10, unit="ns").start()


def make_env(dut, seed):
    return Env(dut, seed, seq_bits=param(dut, "SEQ_BITS", 10), depth=param(dut, "RETRY_FLITS", 64),
               beats=param(dut, "FLIT_BEATS", 8))


async def advance(env, predicate, limit=100000):
    """Write and acknowledge flits until predicate holds, keeping the window half full."""
    env.write_rate = 1.0
    for _ in range(limit):
        if predicate():
            return
        lc = None
        if env.model.outstanding() > env.depth // 2:
            lc = (ACK, env.model.A)
        await env.tick(lc=lc)
    raise AssertionError("numbers did not advance")


async def wait_until(env, predicate, limit, what):
    for _ in range(limit):
        if predicate():
            return
        await env.tick()
    raise AssertionError(f"timed out waiting for {what}")


# Random traffic


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_x4(dut):
    env = make_env(dut, 101)
    await env.start()
    await env.run(4000)
    # few ACKs, a short timer and a low limit: the window fills, the timer fires, escalations
    env.write_rate = 1.0
    env.ack_share = 0.1
    env.nak_share = 0.88
    env.lc_rate = 0.03
    env.timeout = 300
    env.limit = 3
    await env.run(3000)
    env.nak_share = 0.3
    env.ack_share = 0.6
    env.timeout = 1024
    env.limit = 8
    env.lc_rate = 0.3
    await env.run(3000)
    await env.drain()
    env.report()
    s = env.stats
    assert s["replays"] > 150 and s["writes"] > 300 and s["ignored"] > 20 and s["selective"] > 20
    assert s["full_cycles"] > 100 and s["timeouts"] > 0 and s["escalations"] > 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_x2_x1_ready(dut):
    env = make_env(dut, 202)
    await env.start()
    for width, pattern in ((WIDTH_X2, "x2"), (WIDTH_X1, "x1"), (WIDTH_X4, "random")):
        env.width = width
        env.ready_pattern = pattern
        env.write_gap = 0.3 if pattern == "random" else 0.0
        await env.run(2500)
        # width changes only with a retrain, which clears the replay marks
        await env.tick(command=("retrain",))
    await env.drain()
    env.report()
    assert env.stats["replays"] > 100


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def saturated_port(dut):
    # writes every cycle while replays stream back to back: the RAM port is fully used
    env = make_env(dut, 303)
    await env.start()
    env.write_rate = 1.0
    env.start_rate = 1.0
    env.lc_rate = 0.25
    env.ack_share = 0.3
    env.nak_share = 0.5
    await env.run(6000)
    await env.drain()
    env.report()
    assert env.stats["replays"] > 300 and env.stats["writes"] > 300


# Directed


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def full_retry_buffer(dut):
    env = make_env(dut, 404)
    await env.start()
    env.write_rate = 1.0
    env.lc_rate = 0.0
    await wait_until(env, lambda: env.model.outstanding() == env.depth, 20 * env.depth * env.beats, "full")
    await env.run(50)
    assert env.model.outstanding() == env.depth and int(dut.full.value)
    assert env.stats["writes"] == env.depth
    # a go-back over the whole window, then free half and refill
    await env.tick(lc=(GOBACK, env.model.A))
    await wait_until(env, lambda: not env.model.gb_active, 20 * env.depth * env.beats, "go-back end")
    await env.tick(lc=(ACK, env.model.A + env.depth // 2 - 1))
    await env.run(env.beats * 8)
    assert env.stats["goback_flits"] == env.depth
    await env.drain()
    env.report()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def replay_freed_in_same_cycle(dut):
    # the sequencer starts the offered flit in the cycle an ACK frees it: the stream still gets
    # the flit's data and the slot is not rewritten while it is read
    env = make_env(dut, 505)
    await env.start()
    env.lc_rate = 0.0
    env.write_rate = 1.0
    await wait_until(env, lambda: env.model.outstanding() == env.depth, 20 * env.depth * env.beats, "fill")
    env.start_rate = 0.0
    a = env.model.A
    await env.tick(lc=(NAK, a))
    await wait_until(env, lambda: int(dut.replay_pending.value), 10, "offer")
    env.start_rate = 1.0
    await env.tick(lc=(ACK, a))
    env.start_rate = 0.0
    assert env.stream is not None and env.stream[0] == a, "start did not meet the ACK"
    busy_seen = False
    for _ in range(3 * env.beats):
        await env.tick()
        busy_seen |= bool(int(dut.full.value)) and env.model.outstanding() < env.depth
    if env.beats > 4:
        # with two words per slot the prefetch has read the whole flit before the start
        assert busy_seen, "new flit not held off while its slot was read"
    await env.drain()
    env.report()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def goback_overtaken_by_ack(dut):
    # protocol model counterexample 4: go-back NAK for A with one flit outstanding, then an ACK
    # of A before the replay starts. The go-back must end and nothing freed may be replayed.
    env = make_env(dut, 606)
    await env.start()
    env.lc_rate = 0.0
    env.write_rate = 1.0
    await wait_until(env, lambda: env.model.outstanding() == 1, 100, "one flit")
    env.write_rate = 0.0
    env.start_rate = 0.0
    a = env.model.A
    await env.tick(lc=(GOBACK, a))
    await env.tick(lc=(ACK, a))
    assert not env.model.gb_active
    env.start_rate = 1.0
    for _ in range(40):
        await env.tick()
        assert not int(dut.replay_pending.value), "freed flit still offered"
    assert env.stats["replays"] == 0
    # the same with the ACK one cycle after the offer appears and with more flits behind it
    env.write_rate = 1.0
    await wait_until(env, lambda: env.model.outstanding() >= 3, 200, "three flits")
    env.write_rate = 0.0
    env.start_rate = 0.0
    await wait_until(env, lambda: env.write_beats is None, 20, "write end")
    a = env.model.A
    await env.tick(lc=(GOBACK, a))
    await wait_until(env, lambda: int(dut.replay_pending.value), 10, "go-back offer")
    await env.tick(lc=(ACK, a + 1))
    assert env.model.gb_active and env.model.gb_next == env.mask(a + 2)
    env.start_rate = 1.0
    await wait_until(env, lambda: not env.model.gb_active, 100, "go-back end")
    await env.drain()
    assert env.stats["goback_flits"] == 1
    env.report()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def goback_end_meets_last_beat(dut):
    # A go-back from A is under way while a new flit is written, and an ACK of every older flit
    # moves the go-back's next number onto the new flit's number. A flit gets its number, and N
    # moves past it, at its last beat. So with the ACK at or before the last beat the go-back
    # reaches N and ends, and the new flit goes out once, as a new flit. With the ACK after it,
    # N is already past the new flit and the go-back replays it once. Either way the flit stays
    # in the buffer until its own ACK. The ACK is swept over the cycles around the last beat,
    # with the go-back only offered and with its first replay being read.
    env = make_env(dut, 1616)
    await env.start()
    env.lc_rate = 0.0
    env.write_rate = 0.0
    env.start_rate = 0.0
    behind = min(3, env.depth - 2)
    outcomes = []
    for streaming in (False, True):
        for offset in range(max(-3, 2 - env.beats), 4):
            # older flits, then the new flit starts in the cycle the go-back NAK arrives
            env.write_rate = 1.0
            await wait_until(env, lambda: env.model.outstanding() == behind, 40 * env.beats,
                             "older flits")
            env.write_rate = 0.0
            await env.run(2)
            oldest = env.model.A
            newest = env.model.N
            first_start = len(env.starts)
            env.start_rate = 1.0 if streaming else 0.0
            env.write_rate = 1.0
            await env.tick(lc=(GOBACK, oldest))
            env.write_rate = 0.0
            assert env.write_seq == newest and env.write_index == 1

            # the ACK, offset cycles after the last beat
            await env.run(env.beats - 2 + offset)
            assert env.model.gb_active
            assert env.model.N == (newest if offset <= 0 else env.mask(newest + 1))
            if offset == 0:
                assert env.write_index == env.beats - 1, "the ACK misses the last beat"
                assert env.model.gb_next != newest, "the go-back is already at the new flit"
            await env.tick(lc=(ACK, newest - 1))
            assert env.model.A == newest
            env.start_rate = 1.0
            await wait_until(env, lambda: not env.model.gb_active and env.stream is None,
                             20 * env.beats, "go-back end")
            replays = [seq for seq, kind in env.starts[first_start:] if kind == "goback"]
            assert replays.count(newest) == (1 if offset > 0 else 0), (
                f"ACK {offset} cycles after the last beat: go-back replayed {replays}")
            outcomes.append((streaming, offset, replays.count(newest)))

            # still held: a go-back NAK replays it with its data, and only its ACK frees it
            await env.run(4)
            assert env.model.outstanding() == 1 and int(dut.outstanding.value) == 1
            await env.tick(lc=(GOBACK, newest))
            await wait_until(env, lambda: not env.model.gb_active and env.stream is None,
                             20 * env.beats, "replay of the new flit")
            assert env.starts[-1] == (newest, "goback")
            await env.tick(lc=(ACK, newest))
            env.start_rate = 0.0
            await env.run(2)
            assert env.model.outstanding() == 0
    dut._log.info(f"(replay streaming, ACK after the last beat, go-back replays of the new flit): "
                  f"{outcomes}")
    await env.drain()
    env.report()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def goback_moved_by_ack(dut):
    # A go-back from A runs with the sequencer model deciding at flit boundaries, and an ACK frees
    # past the go-back's next number. From there the flits sent must be the new A up to the old
    # N - 1, in order and with no new flit between them (specification, Transmitter rules). The
    # retry buffer shows the moved offer only a few cycles after the ACK, so the ACK is swept over
    # every cycle of a flit time, and the number it frees runs from the go-back's next number up to
    # the last flit but one and the last.
    env = make_env(dut, 1717)
    await env.start()
    env.lc_rate = 0.0
    behind = min(10, env.depth - 1)
    started = 2 if behind > 5 else 1
    # the ACK frees the next flit, two more, all but the last, or all
    every = behind - started - 1
    aheads = sorted({ahead for ahead in (0, 2, every - 1, every) if 0 <= ahead <= every})
    rounds = 0
    for offset in range(env.beats):
        for ahead in aheads:
            env.pace = None
            env.start_rate = 0.0
            env.write_rate = 1.0
            await wait_until(env, lambda: env.model.outstanding() >= behind, 40 * behind * env.beats,
                             "flits to go back over")
            env.write_rate = 0.0
            await wait_until(env, lambda: env.write_beats is None, 2 * env.beats, "write end")
            oldest, newest = env.model.A, env.model.N
            await env.tick(lc=(GOBACK, oldest))

            # one or two go-back flits, then the ACK offset cycles into a flit time
            env.pace = env.beats
            env.pace_origin = env.cycle
            env.start_rate = 1.0
            env.write_rate = 1.0
            first = len(env.decisions)
            await wait_until(env, lambda: [kind for _, kind, *_ in env.decisions[first:]].count("replay") == started,
                             8 * env.beats, "go-back flits before the ACK")
            await env.run(offset)
            assert env.model.gb_active
            freed = env.mask(env.model.gb_next + ahead)
            ack_cycle = env.cycle
            await env.tick(lc=(ACK, freed))
            assert env.model.A == env.mask(freed + 1)
            await wait_until(env, lambda: not env.model.gb_active and env.stream is None, 40 * env.beats,
                             "go-back end")
            await env.run(2 * env.beats)
            decisions = env.decisions[first:]
            env.pace = None

            # no new flit while the go-back runs, and every flit from the new A to the end
            early = [(cycle, seq) for cycle, kind, seq, running in decisions if kind == "new" and running]
            assert not early, (f"ACK of {freed} {offset} cycles into a flit time: new flits {early} "
                               f"sent while the go-back ran")
            before = [seq for cycle, kind, seq, _ in decisions if kind == "replay" and cycle <= ack_cycle]
            assert before == [env.mask(oldest + index) for index in range(len(before))], (
                f"go-back from {oldest} sent {before} before the ACK")
            after = [seq for cycle, kind, seq, _ in decisions if kind == "replay" and cycle > ack_cycle]
            expected = [env.mask(freed + 1 + index) for index in range(env.model.dist(newest, freed) - 1)]
            assert after == expected, (f"ACK of {freed} {offset} cycles into a flit time: go-back sent "
                                       f"{after} after it, expected {expected}")
            news = [seq for _, kind, seq, _ in decisions if kind == "new"]
            assert news and news[0] == newest, f"first new flit {news[:1]}, expected {newest}"
            rounds += 1

            # clean up for the next round
            env.write_rate = 0.0
            env.start_rate = 1.0
            await wait_until(env, lambda: env.write_beats is None and env.stream is None, 4 * env.beats,
                             "quiet")
            await env.ack_all()
            await env.run(2)
    dut._log.info(f"{rounds} go-backs moved by an ACK, {env.stats['goback_flits']} go-back flits")
    assert rounds == env.beats * len(aheads)
    await env.drain()
    env.report()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def repeats_ignored_not_counted(dut):
    env = make_env(dut, 707)
    await env.start()
    env.limit = 2
    env.lc_rate = 0.0
    env.write_rate = 1.0
    await wait_until(env, lambda: env.model.outstanding() >= 6, 400, "six flits")
    env.write_rate = 0.0
    env.start_rate = 0.0
    a = env.model.A
    await env.tick(lc=(GOBACK, a + 1))
    await env.tick(lc=(GOBACK, a + 1))
    await env.tick(lc=(NAK, a + 3))  # covered by the go-back
    await env.tick()
    assert env.stats["ignored"] == 2 and env.model.count == 1
    env.start_rate = 1.0
    # a repeat after the go-back has moved on is still a repeat
    await wait_until(env, lambda: env.stats["goback_flits"] == 2, 100, "two go-back flits")
    await env.tick(lc=(GOBACK, a + 1))
    assert env.model.gb_active and env.model.gb_next != env.mask(a + 1)
    await wait_until(env, lambda: not env.model.gb_active, 200, "go-back end")
    assert env.stats["goback_flits"] == env.model.N - env.mask(a + 1)
    # recently replayed and already queued NAKs
    await env.tick(lc=(NAK, a + 2))
    env.start_rate = 0.0
    await env.tick(lc=(NAK, a + 2))
    await env.run(3)
    assert env.model.queue == set()
    await env.run(3)
    assert int(dut.escalate.value) == 0 and env.stats["escalations"] == 0
    assert env.model.count == 1
    ignored_before = env.stats["ignored"]
    a = env.model.A
    await env.tick(lc=(ACK, a - 1))  # repeat ACK: nothing
    await env.tick(lc=(ACK, a - 5))  # behind A: ignored and counted
    await env.tick(lc=(ACK, env.model.N))  # ACK of N: protocol error
    await env.tick(lc=(NAK, env.model.N + 2))  # beyond N: ignored, never an error
    await env.run(2)
    assert env.stats["ignored"] == ignored_before + 2 and env.stats["protocol"] == 1
    await env.drain()
    env.report()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def escalation_at_limit(dut):
    env = make_env(dut, 808)
    await env.start()
    env.limit = 3
    env.lc_rate = 0.0
    env.write_rate = 1.0
    await wait_until(env, lambda: env.model.outstanding() >= 4, 400, "four flits")
    env.write_rate = 0.0
    env.start_rate = 1.0
    a = env.model.A
    for round_number in range(3):
        await env.tick(lc=(GOBACK, a))
        await wait_until(env, lambda: not env.model.gb_active, 200, "go-back end")
        await env.run(3)
        assert env.stats["escalations"] == (1 if round_number == 2 else 0)
    # a selective replay of A past the limit does not escalate again, an ACK clears the count
    await env.run(env.round_trip())
    await env.tick(lc=(NAK, a))
    await wait_until(env, lambda: env.stats["selective"] == 1, 50, "selective replay")
    await env.run(3)
    assert env.stats["escalations"] == 1 and env.model.count == 4
    await env.tick(lc=(ACK, a))
    assert env.model.count == 0
    # the retrain the link manager answers with clears it too
    await env.tick(lc=(GOBACK, a + 1))
    await env.tick(command=("retrain",))
    assert env.model.count == 0 and not env.model.gb_active
    await env.drain()
    env.report()


# The escalation reaches the link manager at the latest this many cycles after the cycle that
# brought the replay count to the limit (specification, Transmitter rules)
ESCALATION_WAIT = 128


async def fill_for_replays(env, flits):
    env.lc_rate = 0.0
    env.write_rate = 1.0
    await wait_until(env, lambda: env.model.outstanding() >= flits, 40 * flits * env.beats, "flits")
    env.write_rate = 0.0
    await wait_until(env, lambda: env.write_beats is None, 2 * env.beats, "write end")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def escalation_after_selective_replay(dut):
    # The far end ACKs A - 1 only and NAKs A every 240 cycles with the replay timer off. The
    # selective replay that brings the count to LIMITS.ESCALATE is still sent, so the escalation
    # comes in the cycle after the sequencer takes that replay's last beat, never before.
    env = make_env(dut, 1818)
    await env.start()
    env.timeout = 0xFFFF
    for limit, pattern in ((2, "x4"), (3, "x2"), (4, "random")):
        env.limit = limit
        env.ready_pattern = pattern
        await fill_for_replays(env, min(4, env.depth - 1))
        env.start_rate = 1.0
        a = env.model.A
        beats_before = len(env.last_beats)
        escalations_before = len(env.event_cycles.get("escalation", []))
        for _ in range(limit):
            await env.tick(lc=(NAK, a))
            for cycle in range(239):
                await env.tick(lc=(ACK, a - 1) if cycle % env.beats == 0 else None)
        replays = [cycle for cycle, seq in env.last_beats[beats_before:] if seq == env.mask(a)]
        escalations = env.event_cycles.get("escalation", [])[escalations_before:]
        dut._log.info(f"ESCALATE {limit}: last beats of the replays of A in cycles {replays}, "
                      f"escalation in {escalations}")
        assert len(replays) == limit, replays
        assert escalations == [replays[-1] + 1], (
            f"ESCALATE {limit}: escalation in cycles {escalations}, the limit's replay ended in "
            f"cycle {replays[-1]}")
        # the link manager retrains, and an ACK of every flit ends the round
        await env.tick(command=("retrain",))
        await env.ack_all()
        await env.run(4)
    env.ready_pattern = "x4"
    await env.drain()
    env.report()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def escalation_after_timer_goback(dut):
    # No NAKs and a replay timer of 300: the third time-out goes back from A and brings the count
    # to the limit of 3. The escalation comes in the cycle after the sequencer takes the last beat
    # of that go-back's first flit.
    env = make_env(dut, 1919)
    await env.start()
    env.limit = 3
    env.timeout = 300
    await fill_for_replays(env, min(4, env.depth - 1))
    env.start_rate = 1.0
    a = env.model.A
    await wait_until(env, lambda: len(env.event_cycles.get("timeout", [])) == 3, 4 * env.timeout,
                     "three time-outs")
    third = env.event_cycles["timeout"][2] - 1
    await env.run(ESCALATION_WAIT + 10)
    first = [cycle for cycle, seq in env.last_beats if seq == env.mask(a) and cycle > third]
    escalations = env.event_cycles.get("escalation", [])
    dut._log.info(f"third time-out in cycle {third}, last beat of its first flit in {first[:1]}, "
                  f"escalation in {escalations}")
    assert first and escalations == [first[0] + 1], (
        f"escalation in cycles {escalations}, the go-back's first flit ended in cycle {first[:1]}")
    await env.tick(command=("retrain",))
    await env.ack_all()
    await env.drain()
    env.report()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def escalation_wait_bounded(dut):
    # A replay that reaches the limit but is never sent, or whose beats are not taken, still
    # escalates ESCALATION_WAIT cycles after the count reached the limit. A retrain while the
    # escalation waits drops it.
    env = make_env(dut, 2020)
    await env.start()
    env.limit = 1
    env.timeout = 0xFFFF
    await fill_for_replays(env, min(4, env.depth - 1))

    # a counted go-back that the sequencer never starts
    env.start_rate = 0.0
    counted = env.cycle
    await env.tick(lc=(GOBACK, env.model.A))
    await env.run(ESCALATION_WAIT + 20)
    assert env.event_cycles.get("escalation", []) == [counted + ESCALATION_WAIT], env.event_cycles
    await env.tick(command=("retrain",))

    # a selective replay of A whose beats the sequencer stops taking
    env.ready_pattern = "stalled"
    await env.tick(lc=(NAK, env.model.A))
    env.start_rate = 1.0
    await wait_until(env, lambda: env.stream is not None, 20, "replay start")
    counted = env.start_cycles[-1][0]
    env.start_rate = 0.0
    await env.run(ESCALATION_WAIT + 20)
    assert env.event_cycles["escalation"][1:] == [counted + ESCALATION_WAIT], env.event_cycles
    env.ready_pattern = "x4"
    await env.tick(command=("retrain",))
    await env.run(2 * env.beats)

    # a retrain while it waits
    await env.tick(lc=(GOBACK, env.model.A))
    await env.run(50)
    await env.tick(command=("retrain",))
    await env.run(ESCALATION_WAIT + 20)
    assert len(env.event_cycles["escalation"]) == 2, env.event_cycles
    env.start_rate = 1.0
    await env.ack_all()
    await env.drain()
    env.report()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def escalation_hold_upset(dut):
    # One copy of the voted escalation wait is forced idle while an escalation waits, and later
    # forced to a wait at its bound while none does. The vote hides both.
    env = make_env(dut, 2121)
    await env.start()
    env.limit = 1
    env.timeout = 0xFFFF
    await fill_for_replays(env, min(4, env.depth - 1))
    env.start_rate = 0.0
    hold = dut.u_dut.u_controller.u_hold
    counted = env.cycle
    await env.tick(lc=(GOBACK, env.model.A))
    await env.run(10)
    hold.copy1_q.value = 0
    await env.run(ESCALATION_WAIT)
    assert env.event_cycles.get("escalation", []) == [counted + ESCALATION_WAIT], env.event_cycles
    await env.tick(command=("retrain",))
    await env.run(4)
    # phase HOLD_SEND above an age of all ones
    hold.copy2_q.value = (2 << 7) | 0x7F
    await env.run(ESCALATION_WAIT + 10)
    assert len(env.event_cycles["escalation"]) == 1, env.event_cycles
    env.start_rate = 1.0
    await env.ack_all()
    await env.drain()
    env.report()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def replay_timer(dut):
    env = make_env(dut, 909)
    await env.start()
    env.timeout = 60
    env.lc_rate = 0.0
    env.write_rate = 1.0
    await wait_until(env, lambda: env.model.outstanding() >= 2, 100, "two flits")
    env.write_rate = 0.0
    await env.run(400)
    assert env.stats["timeouts"] >= 3
    # an ACK that frees restarts it, an ACK that frees nothing does not
    env.start_rate = 0.0
    timeouts = env.stats["timeouts"]
    for _ in range(5):
        await env.run(40)
        await env.tick(lc=(ACK, env.model.A - 1))
    assert env.stats["timeouts"] > timeouts
    # the timer stops while the link is not up and when nothing is outstanding
    env.link_state = LINK_RETRAIN_STATE
    timeouts = env.stats["timeouts"]
    await env.run(200)
    assert env.stats["timeouts"] == timeouts
    env.link_state = LINK_UP_STATE
    env.start_rate = 1.0
    await env.ack_all()
    await env.run(200)
    assert env.stats["timeouts"] == timeouts
    await env.drain()
    env.report()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def link_up_with_wrap(dut):
    env = make_env(dut, 1010)
    await env.start()
    space = 1 << env.seq_bits
    env.lc_rate = 0.0
    env.write_rate = 1.0
    env.start_rate = 0.0
    # run the numbers past the wrap, freeing as we go
    await advance(env, lambda: env.model.N == space - 2)
    await advance(env, lambda: env.model.N == 2)
    await wait_until(env, lambda: env.write_beats is None, 20, "write end")
    await env.run(4 * env.beats)
    env.write_rate = 0.0
    await wait_until(env, lambda: env.write_beats is None, 20, "write end")
    # link goes down and comes back with the far end's E across the wrap
    env.link_state = LINK_RETRAIN_STATE
    await env.tick(command=("retrain",))
    await env.run(20)
    env.link_state = LINK_UP_STATE
    behind = min(6, env.model.outstanding() - 1)
    far_e = env.mask(env.model.N - behind)
    assert far_e > env.model.N or env.model.A > far_e, "window does not cross the wrap"
    await env.tick(command=("link_up", far_e))
    assert env.model.A == far_e and env.model.gb_active and env.stats["protocol"] == 0
    env.start_rate = 1.0
    await wait_until(env, lambda: not env.model.gb_active, 200, "go-back end")
    assert env.stats["goback_flits"] == behind
    # a far E outside A..N is a protocol error: nothing freed, go-back from A
    a = env.model.A
    await env.tick(command=("link_up", a - 3))
    await env.run(2)
    assert env.stats["protocol"] == 1 and env.model.A == a
    await env.drain()
    env.report()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def sequence_wrap_during_goback(dut):
    env = make_env(dut, 1111)
    await env.start()
    space = 1 << env.seq_bits
    env.lc_rate = 0.0
    env.write_rate = 1.0
    env.start_rate = 0.0
    span = env.depth // 2
    await advance(env, lambda: env.model.N == space - span // 2)
    env.write_rate = 1.0
    await wait_until(env, lambda: env.model.N < env.model.A, 8 * span * env.beats, "wrap")
    env.write_rate = 0.3
    start = env.model.A
    await env.tick(lc=(GOBACK, start))
    env.start_rate = 1.0
    await wait_until(env, lambda: not env.model.gb_active, 600, "go-back end")
    assert env.stats["goback_flits"] >= span // 2
    await env.drain()
    env.report()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def retrain_clears_replays(dut):
    env = make_env(dut, 1212)
    await env.start()
    env.lc_rate = 0.0
    env.write_rate = 1.0
    await wait_until(env, lambda: env.model.outstanding() >= 10, 400, "ten flits")
    env.write_rate = 0.0
    env.start_rate = 0.0
    a, n = env.model.A, env.model.N
    await env.tick(lc=(NAK, a + 5))
    await env.tick(lc=(NAK, a + 7))
    env.start_rate = 1.0
    await wait_until(env, lambda: env.stats["replays"] == 1, 40, "one replay")
    env.start_rate = 0.0
    await env.tick(lc=(GOBACK, a + 2))
    await env.tick(command=("retrain",))
    assert env.model.A == a + 2 and env.model.N == n
    assert not env.model.gb_active and not env.model.queue and not env.model.marks
    await env.run(5)
    assert not int(dut.replay_pending.value)
    # marks were cleared, so the flit replayed before the retrain can be NAKed again
    await env.tick(lc=(NAK, a + 5))
    assert a + 5 in env.model.queue
    env.start_rate = 1.0
    await env.drain()
    env.report()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def session_end_under_traffic(dut):
    env = make_env(dut, 1313)
    await env.start()
    env.write_rate = 1.0
    env.lc_rate = 0.2
    for _ in range(3):
        await env.run(700 + env.rng.randrange(200))
        outstanding = env.model.outstanding()
        await env.tick(command=("session_end",))
        assert env.model.N == 0 and env.model.A == 0
        await env.tick()
        assert env.stats["gobacks"] >= 0
        assert int(dut.event_discarded.value) == outstanding
        await env.run(200)
    await env.drain()
    env.report()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_under_traffic(dut):
    env = make_env(dut, 1414)
    await env.start()
    env.write_rate = 1.0
    env.lc_rate = 0.3
    for length in (600, 37, 1200):
        await env.run(length)
        await env.reset(cycles=2 + length % 3)
        # write in the very first cycle after reset
        saved = env.write_rate
        env.write_rate = 1.0
        await env.tick()
        assert env.write_beats is not None and env.write_index == 1 and env.write_seq == 0
        env.write_rate = saved
    await env.run(1500)
    await env.drain()
    env.report()
    assert env.stats["replays"] > 50


EVENT_OUTPUTS = ("event_selective", "event_goback", "event_timeout", "event_escalation",
                 "event_ignored", "event_protocol_error", "event_discarded", "event_other",
                 "escalate")


def assert_events_quiet(dut, when):
    raised = {name: int(getattr(dut, name).value) for name in EVENT_OUTPUTS}
    raised = {name: value for name, value in raised.items() if value}
    assert not raised, f"{when}: events {raised} with no traffic"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def events_quiet_after_reset(dut):
    # the first cycle after rst_n rises shows the reset values, and the statistics count in it
    env = make_env(dut, 1515)
    await env.start()
    for length in (0, 400, 53):
        if length:
            env.write_rate = 1.0
            env.lc_rate = 0.3
            await env.run(length)
            await env.reset(cycles=2 + length % 3)
        assert_events_quiet(dut, "first cycle after reset")
        env.write_rate = 0.0
        env.lc_rate = 0.0
        for _ in range(2 * env.beats):
            await env.tick()
            assert_events_quiet(dut, f"cycle {env.cycle} after reset")
        assert env.model.outstanding() == 0
    env.write_rate = 1.0
    env.lc_rate = 0.3
    await env.run(300)
    await env.drain()
    env.report()
    assert env.stats["writes"] > 50


# Runner

RTL = [
    "um_pkg.sv",
    "if/um_retry_if.sv",
    "if/um_rx_lc_if.sv",
    "if/um_alarm_if.sv",
    "if/um_link_status_if.sv",
    "lib/um_secded_pkg.sv",
    "lib/um_secded_encode.sv",
    "lib/um_secded_decode.sv",
    "lib/um_ram_1p.sv",
    "lib/um_ram_1p_ecc.sv",
    "lib/um_vote_reg.sv",
    "replay/um_retry_buffer.sv",
    "replay/um_replay_queue.sv",
    "replay/um_replay_controller.sv",
    "replay/um_replay.sv",
]
TESTBENCH = [
    "dv/checkers/um_reset_seen.sv",
    "dv/checkers/um_replay_checker.sv",
    "dv/tests/unit/replay/um_replay_tb.sv",
]

FULL_SIZE_TESTS = [
    "random_x4",
    "random_x2_x1_ready",
    "saturated_port",
    "full_retry_buffer",
    "replay_freed_in_same_cycle",
    "goback_overtaken_by_ack",
    "goback_end_meets_last_beat",
    "goback_moved_by_ack",
    "repeats_ignored_not_counted",
    "escalation_at_limit",
    "escalation_after_selective_replay",
    "escalation_after_timer_goback",
    "escalation_wait_bounded",
    "escalation_hold_upset",
    "replay_timer",
    "link_up_with_wrap",
    "sequence_wrap_during_goback",
    "retrain_clears_replays",
    "session_end_under_traffic",
    "reset_under_traffic",
    "events_quiet_after_reset",
]

SMALL_TESTS = [
    "random_x4",
    "random_x2_x1_ready",
    "saturated_port",
    "full_retry_buffer",
    "replay_freed_in_same_cycle",
    "goback_overtaken_by_ack",
    "goback_end_meets_last_beat",
    "goback_moved_by_ack",
    "escalation_after_selective_replay",
    "escalation_after_timer_goback",
    "escalation_wait_bounded",
    "replay_timer",
    "link_up_with_wrap",
    "sequence_wrap_during_goback",
    "session_end_under_traffic",
    "reset_under_traffic",
    "events_quiet_after_reset",
]


def run_case(name, testcase, parameters=None):
    # Every case of one size shares a build, so parallel workers take turns on it
    lock_path = build_root() / f"{name}.lock"
    lock_path.parent.mkdir(parents=True, exist_ok=True)
    with open(lock_path, "w", encoding="utf-8") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        results = run(name=name, toplevel="um_replay_tb", rtl=RTL, sources=TESTBENCH,
                      testcase=testcase, parameters=parameters or {})
    from cocotb_tools.runner import get_results

    _, failures = get_results(results)
    assert failures == 0, f"{testcase} failed"


@pytest.mark.parametrize("testcase", FULL_SIZE_TESTS)
def test_replay(testcase):
    run_case("replay", testcase)


@pytest.mark.parametrize("testcase", SMALL_TESTS)
def test_replay_small(testcase):
    # the sizes of the formal proof: 4-bit numbers, 4 slots, 2 beats per flit. The last word is
    # then also the first one a replay reads, so the CRC comes one cycle after the last beat.
    run_case("replay_small", testcase,
             {"SEQ_BITS": 4, "RETRY_FLITS": 4, "FLIT_BEATS": 2, "CRC_DELAY": 1})


if __name__ == "__main__":
    pytest.main([__file__])
