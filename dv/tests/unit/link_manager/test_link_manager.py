"""Link manager against a far end written from the specification."""

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from cocotb_run import rtl_root, run
from link_model import (
    BLOCK_PERIOD,
    CHECK,
    DISABLED,
    EXCHANGE,
    FAILED,
    FLIT_CYCLES,
    LOCK,
    LOCK_CYCLES,
    RETRAIN,
    RETRAIN_CYCLES,
    SETTLE_CYCLES,
    STATE_NAMES,
    UP,
    WIDTH_NONE,
    WIDTH_X1,
    WIDTH_X2,
    WIDTH_X4,
    Block,
    DelayLine,
    FarEnd,
    LaneReceiver,
    lane_choice,
    lane_set,
)

LATENCY = 60
FAR_BLOCK_PHASE = 500
WATCHDOG_MS = 20

TX_MODE_OFF, TX_MODE_FILLER, TX_MODE_CONTROL, TX_MODE_FLITS = range(4)
MODE_OF_STATE = {
    DISABLED: TX_MODE_OFF,
    LOCK: TX_MODE_FILLER,
    EXCHANGE: TX_MODE_FILLER,
    CHECK: TX_MODE_CONTROL,
    UP: TX_MODE_FLITS,
    RETRAIN: TX_MODE_FILLER,
    FAILED: TX_MODE_FILLER,
}


class Packed:
    """Field offsets of a packed struct, fields listed first (most significant) to last."""

    def __init__(self, fields):
        self.offsets = {}
        self.widths = {}
        position = sum(width for _, width in fields)
        self.width = position
        for name, width in fields:
            position -= width
            self.offsets[name] = position
            self.widths[name] = width

    def get(self, value, name):
        return value >> self.offsets[name] & ((1 << self.widths[name]) - 1)

    def pack(self, **values):
        word = 0
        for name, value in values.items():
            assert 0 <= value < 1 << self.widths[name], name
            word |= value << self.offsets[name]
        return word


CONFIG = Packed(
    [
        ("link_enable", 1),
        ("allowed_lanes", 4),
        ("replay_timeout", 16),
        ("nak_retry_timeout", 16),
        ("round_trip_x4", 10),
        ("round_trip_x2", 10),
        ("round_trip_x1", 10),
        ("escalation_limit", 4),
        ("lock_miss_limit", 4),
        ("check_pass_count", 4),
        ("pause_timeout", 8),
        ("degrade_window", 24),
        ("degrade_threshold", 16),
        ("train_timeout", 20),
    ]
)
LANE_MAP = Packed([("width", 2), ("lane3", 2), ("lane2", 2), ("lane1", 2), ("lane0", 2)])
STATUS = Packed(
    [
        ("state", 3),
        ("tx_lanes", 10),
        ("rx_lanes", 10),
        ("lane_locked", 4),
        ("lanes_reversed", 1),
        ("rx_lane_good", 4),
        ("far_lane_good", 4),
        ("lane_degraded", 4),
        ("session", 1),
        ("session_confirmed", 1),
        ("fatal_cause", 8),
        ("retry_outstanding", 7),
        ("hold_occupancy", 6),
    ]
)
EVENT_BITS = [
    ("lane_corrected", 8),
    ("lane_block_error", 4),
    ("flit_sent", 1),
    ("flit_received", 1),
    ("flit_uncorrectable", 1),
    ("flit_crc_error", 1),
    ("flit_duplicate", 1),
    ("hold_overflow", 1),
    ("nak_sent", 1),
    ("goback_sent", 1),
    ("replay_selective", 1),
    ("replay_goback", 1),
    ("replay_timeout", 1),
    ("replay_escalation", 1),
    ("ack_nak_ignored", 1),
    ("protocol_error", 1),
    ("ingress_drop", 1),
    ("ingress_abort", 1),
    ("retry_discarded", 7),
    ("retrain", 1),
    ("degrade", 1),
    ("session_end", 1),
]
EVENTS = Packed(EVENT_BITS)
DEFAULT_CONFIG = dict(
    link_enable=1,
    allowed_lanes=0xF,
    replay_timeout=1024,
    nak_retry_timeout=512,
    round_trip_x4=160,
    round_trip_x2=208,
    round_trip_x1=304,
    escalation_limit=8,
    lock_miss_limit=4,
    check_pass_count=4,
    pause_timeout=16,
    degrade_window=65536,
    degrade_threshold=2048,
    train_timeout=16384,
)


def map_lanes(value):
    width = LANE_MAP.get(value, "width")
    count = {WIDTH_NONE: 0, WIDTH_X1: 1, WIDTH_X2: 2, WIDTH_X4: 4}[width]
    return width, tuple(LANE_MAP.get(value, f"lane{slot}") for slot in range(count))


class Env:
    """DUT plus far end, stepped on the falling edge."""

    def __init__(self, dut, far=None, dut_expected_seq=0, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.far = far or FarEnd()
        self.now = 0
        self.config = dict(DEFAULT_CONFIG)
        self.dut_expected_seq = dut_expected_seq
        self.dut_rx = LaneReceiver()
        self.far_rx = LaneReceiver()
        self.dut_tx_line = DelayLine(LATENCY, 0)
        self.far_tx_line = DelayLine(LATENCY, 0)
        self.to_far = []
        self.to_dut = []
        self.dut_state = DISABLED
        self.dut_tx_lanes = ()
        self.dut_rx_lanes = ()
        self.dut_width = WIDTH_NONE
        self.dut_lane_good = 0
        self.far_lane_good = 0
        self.dut_flit_timer = 0
        self.far_flit_timer = 0
        self.flit_error_rate = 0.0
        self.suppress_traffic_to_dut = False
        self.hold_empty = 1
        self.fatal = 0
        self.pulses = set()
        self.corrected = None
        self.block_errors = 0
        self.reversed = 0
        self.written = {}
        self.transitions = []
        self.link_ups = []
        self.retrain_pulses = []
        self.session_ends = []
        self.events = []
        self.far_session_end_hook = None
        self.rst_n = 1
        self.config_dirty = False
        self.far_block_override = None
        self.far_blocks = []

    def write(self, name, value):
        if self.written.get(name) != value:
            getattr(self.dut, name).value = value
            self.written[name] = value

    def apply_config(self):
        # Written with the other inputs at the next falling edge
        self.config_dirty = True

    async def reset(self, cycles=5):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.written.clear()
        for name in (
            "lane_locked",
            "lane_number",
            "reversed",
            "lane_good",
            "block_error",
            "param_valid",
            "param",
            "good_control",
            "good_traffic",
            "bad_flit",
            "expected_seq",
            "corrected_valid",
            "lane_corrected",
            "escalate",
            "fatal",
            "link_restart",
            "retrain_request",
        ):
            self.write(name, 0)
        self.write("hold_empty", 1)
        self.write("config_regs", CONFIG.pack(**self.config))
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.dut_state = DISABLED

    def pulse(self, name):
        self.pulses.add(name)

    async def run(self, cycles, until=None):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.cycle()
            # session_end follows hold_empty in the same cycle, so it is sampled
            # once the inputs written above have settled
            await ReadOnly()
            if int(self.dut.session_end.value):
                self.session_ends.append((self.now, self.dut_state))
                # The unpacker holds its fatal causes until the session ends
                self.fatal = 0
            events = int(self.dut.events.value)
            if events:
                self.events.append((self.now, events))
            if until is not None and until():
                return True
        return False

    async def wait_state(self, state, limit):
        reached = await self.run(limit, until=lambda: self.dut_state == state)
        assert reached, (
            f"DUT did not reach {STATE_NAMES[state]} in {limit} cycles "
            f"(DUT {STATE_NAMES[self.dut_state]}, far {STATE_NAMES[self.far.state]})"
        )

    def cycle(self):
        dut = self.dut
        self.now += 1
        now = self.now

        # Observe
        state = int(dut.state.value)
        tx_enable = int(dut.tx_lane_enable.value)
        assert int(dut.tx_mode.value) == MODE_OF_STATE[state], "tx_mode does not match the state"
        if state != self.dut_state:
            self.transitions.append((now, state))
            if state == CHECK:
                self.dut_width, self.dut_tx_lanes = map_lanes(int(dut.tx_lanes.value))
                rx_width, self.dut_rx_lanes = map_lanes(int(dut.rx_lanes.value))
                assert rx_width == self.dut_width
                self.dut_flit_timer = 0
            self.dut_state = state
        if int(dut.link_up.value):
            self.link_ups.append((now, int(dut.far_expected_seq.value)))
        if int(dut.retrain.value):
            self.retrain_pulses.append((now, state))

        # Lanes, with the channel latency
        dut_tx = self.dut_tx_line.push(tx_enable)
        far_tx = self.far_tx_line.push(self.far.tx_enable())
        self.far_lane_good = self.far_rx.step(now, dut_tx)
        self.dut_lane_good = self.dut_rx.step(now, far_tx)

        # Parameter blocks
        if now % BLOCK_PERIOD == 0 and state != DISABLED:
            self.to_far.append((now + LATENCY, "block", Block.unpack(int(dut.local_param.value))))
        if now % BLOCK_PERIOD == FAR_BLOCK_PHASE and self.far.state != DISABLED:
            block = self.far_block_override or self.far.block()
            self.far_blocks.append((now, block))
            self.to_dut.append((now + LATENCY, "block", block))

        # Flits at the width of each transmitter
        if state in (CHECK, UP):
            self.dut_flit_timer += 1
            if self.dut_flit_timer >= FLIT_CYCLES[self.dut_width]:
                self.dut_flit_timer = 0
                kind = "control" if state == CHECK else "traffic"
                self.to_far.append((now + LATENCY, kind, self.dut_tx_lanes))
        far_kind = self.far.sending()
        if far_kind:
            self.far_flit_timer += 1
            if self.far_flit_timer >= FLIT_CYCLES[self.far.width]:
                self.far_flit_timer = 0
                self.to_dut.append((now + LATENCY, far_kind, self.far.tx_lanes))
        else:
            self.far_flit_timer = 0

        # Deliver to the far end
        far_flit = None
        while self.to_far and self.to_far[0][0] <= now:
            _, kind, item = self.to_far.pop(0)
            if kind == "block":
                if self.far_lane_good:
                    self.far.take_block(item)
            elif self.far.state in (CHECK, UP):
                good = item == self.far.rx_lanes and not (lane_set(item) & ~self.far_lane_good)
                far_flit = kind if good else "bad"
        far_session_before = self.far.session
        self.far.step(self.far_lane_good, far_flit)
        if far_session_before and not self.far.session and self.far_session_end_hook:
            self.far_session_end_hook()

        # Deliver to the DUT
        param_valid = 0
        param = self.written.get("param", 0)
        good_control = good_traffic = bad_flit = 0
        rx_enable = state in (CHECK, UP)
        while self.to_dut and self.to_dut[0][0] <= now:
            _, kind, item = self.to_dut.pop(0)
            if kind == "block":
                if self.dut_lane_good:
                    param_valid = 1
                    param = item.pack()
            elif rx_enable:
                good = item == self.dut_rx_lanes and not (lane_set(item) & ~self.dut_lane_good)
                if good and self.flit_error_rate and self.rng.random() < self.flit_error_rate:
                    good = False
                if kind == "traffic" and self.suppress_traffic_to_dut:
                    continue
                if not good:
                    bad_flit = 1
                elif kind == "control":
                    good_control = 1
                else:
                    good_traffic = 1

        self.write("lane_good", self.dut_lane_good)
        self.write("lane_locked", self.physical(self.dut_lane_good))
        self.write("reversed", self.reversed)
        self.write("param_valid", param_valid)
        self.write("param", param)
        self.write("good_control", good_control)
        self.write("good_traffic", good_traffic)
        self.write("bad_flit", bad_flit)
        self.write("expected_seq", self.dut_expected_seq)
        self.write("hold_empty", self.hold_empty)
        self.write("fatal", self.fatal)
        if self.corrected:
            self.write("corrected_valid", 1)
            self.write("lane_corrected", self.corrected.pop(0))
        else:
            self.write("corrected_valid", 0)
            self.write("lane_corrected", 0)
        if self.block_errors:
            self.write("block_error", self.block_errors)
            self.block_errors = 0
        else:
            self.write("block_error", 0)
        if self.config_dirty:
            self.write("config_regs", CONFIG.pack(**self.config))
            self.config_dirty = False
        if self.rst_n != self.written.get("rst_n"):
            self.dut.rst_n.value = self.rst_n
            self.written["rst_n"] = self.rst_n
            if not self.rst_n:
                self.dut_state = DISABLED
        for name in ("escalate", "link_restart", "retrain_request"):
            self.write(name, 1 if name in self.pulses else 0)
        self.pulses.clear()

    def physical(self, logical):
        if not self.reversed:
            return logical
        return sum(1 << (3 - lane) for lane in range(4) if logical >> lane & 1)

    def status(self):
        return int(self.dut.status.value)

    def events_with(self, name):
        return [time for time, value in self.events if EVENTS.get(value, name)]

    def states_since(self, time):
        return [state for when, state in self.transitions if when >= time]


async def start(dut, **kwargs):
    dut.rst_n.value = 0
    Clock(dut.clk, 10, unit="ns").start()
    env = Env(dut, **kwargs)
    await env.reset()
    return env


async def bring_up(env, limit=20 * BLOCK_PERIOD):
    await env.wait_state(UP, limit)
    reached = await env.run(limit, until=lambda: env.far.state == UP and env.dut_state == UP)
    assert reached, f"far end stuck in {STATE_NAMES[env.far.state]}"


def check_maps(env, width, tx_lanes, rx_lanes):
    status = env.status()
    tx_width, tx_map = map_lanes(STATUS.get(status, "tx_lanes"))
    rx_width, rx_map = map_lanes(STATUS.get(status, "rx_lanes"))
    assert (tx_width, tx_map) == (width, tx_lanes), f"tx lanes {tx_width} {tx_map}"
    assert (rx_width, rx_map) == (width, rx_lanes), f"rx lanes {rx_width} {rx_map}"
    if env.dut_state in (CHECK, UP):
        assert int(env.dut.tx_lane_enable.value) == lane_set(tx_lanes)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def bring_up_x4(dut):
    """Training from reset to up at x4, every state's outputs on the way."""
    far = FarEnd(expected_seq=0x155)
    env = await start(dut, far=far, dut_expected_seq=0x2A3)

    # Reset values and the first cycle after reset
    await env.run(1)
    assert env.dut_state in (DISABLED, LOCK)
    await env.run(1)
    assert env.dut_state == LOCK
    assert int(dut.tx_lane_enable.value) == 0xF
    assert int(dut.rx_enable.value) == 0 and int(dut.accept_messages.value) == 0

    await env.wait_state(EXCHANGE, 4 * BLOCK_PERIOD)
    local = Block.unpack(int(dut.local_param.value))
    assert local.lane_good == 0xF and local.state == EXCHANGE and local.session == 0
    assert local.expected_seq == 0x2A3

    await env.wait_state(CHECK, 8 * BLOCK_PERIOD)
    assert int(dut.rx_enable.value) == 1
    check_maps(env, WIDTH_X4, (0, 1, 2, 3), (0, 1, 2, 3))

    await bring_up(env)
    assert env.states_since(0) == [LOCK, EXCHANGE, CHECK, UP]
    assert len(env.link_ups) == 1 and env.link_ups[0][1] == 0x155, env.link_ups
    await env.run(4 * BLOCK_PERIOD)
    assert env.dut_state == UP and env.far.state == UP
    local = Block.unpack(int(dut.local_param.value))
    assert local.ready == 1 and local.session == 1 and local.state == UP
    status = env.status()
    assert STATUS.get(status, "session") == 1 and STATUS.get(status, "session_confirmed") == 1
    assert STATUS.get(status, "far_lane_good") == 0xF
    assert STATUS.get(status, "fatal_cause") == 0 and STATUS.get(status, "hold_occupancy") == 0
    assert int(dut.accept_messages.value) == 1
    assert not env.events and not env.session_ends
    # Retrain pulses only on entering lock from disabled, never while training went on
    assert [state for _, state in env.retrain_pulses] == [LOCK]


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def reversed_lanes(dut):
    """The specification's example: reversed wiring, one transmit path dead, x2 on both sides."""
    # The DUT is the side whose receiver loses logical lane 0
    env = await start(dut)
    env.reversed = 1
    env.dut_rx.dead = 0b0001
    await env.run(2)
    first_good = None
    while env.dut_state == LOCK:
        await env.run(1)
        if first_good is None and env.dut_lane_good:
            first_good = env.now
    assert env.dut_state == EXCHANGE
    # Not every allowed lane is good, so the move waits four block periods
    exchange_time = env.transitions[-1][0]
    assert exchange_time - first_good >= SETTLE_CYCLES, exchange_time - first_good
    assert exchange_time - first_good <= SETTLE_CYCLES + 4
    assert Block.unpack(int(dut.local_param.value)).lane_good == 0b1110
    await bring_up(env, limit=30 * BLOCK_PERIOD)
    check_maps(env, WIDTH_X2, (0, 1), (2, 3))
    assert env.far.tx_lanes == (2, 3) and env.far.rx_lanes == (0, 1)
    status = env.status()
    assert STATUS.get(status, "lanes_reversed") == 1
    # The far end now sends only on its lanes 2-3, logical 2-3 here, physical 1-0
    assert STATUS.get(status, "lane_locked") == 0b0011
    assert STATUS.get(status, "rx_lane_good") == 0b1100

    # Now the DUT is the side whose transmit lane 0 is dead
    env2 = Env(dut)
    await env2.reset()
    env2.far_rx.dead = 0b0001
    await bring_up(env2, limit=30 * BLOCK_PERIOD)
    check_maps(env2, WIDTH_X2, (2, 3), (0, 1))
    assert int(dut.tx_lane_enable.value) == 0b1100


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def widths_differ(dut):
    """Different masks on the two sides: the narrower width wins, lanes per receiver."""
    # DUT receives only lane 2, far receives lanes 2-3: x1 on lane 2 both ways
    env = await start(dut)
    env.dut_rx.dead = 0b1011
    env.far_rx.dead = 0b0011
    await bring_up(env, limit=30 * BLOCK_PERIOD)
    check_maps(env, WIDTH_X1, (2,), (2,))

    # CTRL.LANES limits the allowed lanes at the next lock: x2 on lanes 0-1, the rest idle
    env2 = Env(dut)
    env2.config["allowed_lanes"] = 0b0011
    env2.far.allowed = 0xF
    await env2.reset()
    await env2.run(3)
    assert int(dut.tx_lane_enable.value) == 0b0011
    await bring_up(env2, limit=30 * BLOCK_PERIOD)
    check_maps(env2, WIDTH_X2, (0, 1), (0, 1))
    assert Block.unpack(int(dut.local_param.value)).lane_good == 0b0011

    # x4 far, x2 here (lanes 0-1): the DUT transmits on 0-1 of the far mask
    env3 = Env(dut)
    env3.dut_rx.dead = 0b1000
    await env3.reset()
    await bring_up(env3, limit=30 * BLOCK_PERIOD)
    check_maps(env3, WIDTH_X2, (0, 1), (0, 1))
    assert STATUS.get(env3.status(), "far_lane_good") == 0xF


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def far_reset(dut):
    """A far end reset under traffic ends the session here, in exchange, once the hold buffer is empty."""
    env = await start(dut, far=FarEnd(expected_seq=17), dut_expected_seq=40)
    await bring_up(env)
    assert Block.unpack(int(dut.local_param.value)).session == 1

    # Far end reset: its lanes go quiet for a while, then train anew without a session
    mark = env.now
    env.far = FarEnd(expected_seq=0)
    env.far.enable = False
    env.hold_empty = 0
    await env.run(300)
    env.far.enable = True
    await env.wait_state(EXCHANGE, 12 * BLOCK_PERIOD)
    assert RETRAIN in env.states_since(mark)
    # The session cannot end while the hold buffer holds flits
    await env.run(3 * BLOCK_PERIOD)
    assert env.dut_state == EXCHANGE and not env.session_ends
    assert Block.unpack(int(dut.local_param.value)).session == 1
    env.hold_empty = 1
    await env.run(2)
    assert len(env.session_ends) == 1 and env.session_ends[0][1] == EXCHANGE
    assert env.events_with("session_end") == [env.session_ends[0][0]]
    await env.run(2)
    assert Block.unpack(int(dut.local_param.value)).session == 0
    assert int(dut.accept_messages.value) == 0
    await bring_up(env)
    assert env.link_ups[-1][1] == 0
    assert len(env.session_ends) == 1
    await env.run(500)
    assert int(dut.accept_messages.value) == 1


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def side_without_session_waits(dut):
    """After its own reset the DUT stays in exchange while the far end still shows its session."""
    env = await start(dut)
    await bring_up(env)
    far = env.far
    assert far.session == 1

    # DUT reset; the far end keeps its session until its hold buffer drains
    far.hold_session_end = True
    env.rst_n = 0
    await env.run(5)
    env.rst_n = 1
    await env.wait_state(EXCHANGE, 10 * BLOCK_PERIOD)
    wait_start = env.now
    reached = await env.run(6 * BLOCK_PERIOD, until=lambda: env.far.state == EXCHANGE)
    assert reached, STATE_NAMES[env.far.state]
    await env.run(4 * BLOCK_PERIOD)
    assert env.dut_state == EXCHANGE, "DUT left exchange while the far end had a session"
    assert CHECK not in env.states_since(wait_start)
    far.hold_session_end = False
    await bring_up(env)
    assert far.session_ends == 1
    assert Block.unpack(int(dut.local_param.value)).session == 1


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def exchange_ignores_training_blocks(dut):
    """In exchange, far blocks in lock or retrain are not used even when they agree."""
    env = await start(dut)
    for state in (RETRAIN, LOCK):
        env.far_block_override = Block(state, 0, 0xF, 0, 0)
        await env.wait_state(EXCHANGE, 6 * BLOCK_PERIOD)
        await env.run(5 * BLOCK_PERIOD)
        assert env.dut_state == EXCHANGE, STATE_NAMES[env.dut_state]
        # The same fields with an exchange state go on
        env.far_block_override = Block(EXCHANGE, 0, 0xF, 0, 0)
        await env.wait_state(CHECK, 3 * BLOCK_PERIOD)
        env.far_block_override = None
        env.pulse("link_restart")
        await env.wait_state(LOCK, 5)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def exchange_forgets_lock_blocks(dut):
    """Far blocks read in lock are forgotten on entering exchange. Lane 3 never locks, so lock waits
    its four block periods. The far end shows check in agreeing blocks for the first two of them and
    lock after that, so the DUT must wait in exchange rather than go on to check at once."""
    env = await start(dut)
    env.dut_rx.dead = 0b1000
    env.far_block_override = Block(CHECK, 0, 0xF, 0, 0)
    await env.run(6 * BLOCK_PERIOD, until=lambda: env.dut_lane_good != 0)
    await env.run(2 * BLOCK_PERIOD + BLOCK_PERIOD // 2)
    assert env.dut_state == LOCK, STATE_NAMES[env.dut_state]
    env.far_block_override = Block(LOCK, 0, 0xF, 0, 0)
    await env.wait_state(EXCHANGE, 2 * BLOCK_PERIOD)
    await env.run(3 * BLOCK_PERIOD)
    assert env.states_since(0) == [LOCK, EXCHANGE], [STATE_NAMES[state] for state in env.states_since(0)]

    # Two agreeing blocks received in exchange go on
    env.far_block_override = Block(EXCHANGE, 0, 0xF, 0, 0)
    await env.wait_state(CHECK, 3 * BLOCK_PERIOD)
    env.far_block_override = None
    env.pulse("link_restart")
    await env.wait_state(LOCK, 5)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def exchange_waits_for_allowed_lanes(dut):
    """CTRL.LANES allows lanes 1-2 here and every lane at the far end. The far end advertises lanes
    0-2, as it would with lane 0 still locked from before the DUT's CTRL.LANES took effect, so x1
    would have the DUT send on lane 0. The DUT must never send outside its CTRL.LANES: it waits in
    exchange until the far mask drops lane 0, then checks at x1 on lane 1 and comes up."""
    dut.rst_n.value = 0
    Clock(dut.clk, 10, unit="ns").start()
    env = Env(dut)
    env.config["allowed_lanes"] = 0b0110
    await env.reset()
    env.far_block_override = Block(EXCHANGE, 0, 0b0111, 0, 0)
    await env.wait_state(EXCHANGE, 6 * BLOCK_PERIOD)
    assert Block.unpack(int(dut.local_param.value)).lane_good == 0b0110
    await env.run(4 * BLOCK_PERIOD)
    assert env.dut_state == EXCHANGE, STATE_NAMES[env.dut_state]

    env.far_block_override = Block(EXCHANGE, 0, 0b0110, 0, 0)
    await env.wait_state(CHECK, 3 * BLOCK_PERIOD)
    check_maps(env, WIDTH_X1, (1,), (1,))
    env.far_block_override = None
    await bring_up(env, limit=30 * BLOCK_PERIOD)
    check_maps(env, WIDTH_X1, (1,), (1,))


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def new_session_confirmation(dut):
    """A new session accepts no messages until a good idle or payload flit arrives."""
    env = await start(dut)
    env.suppress_traffic_to_dut = True
    await env.wait_state(UP, 20 * BLOCK_PERIOD)
    # Up through own check and far ready, not through traffic
    assert STATUS.get(env.status(), "session") == 1
    await env.run(2000)
    assert int(dut.accept_messages.value) == 0
    assert STATUS.get(env.status(), "session_confirmed") == 0
    env.suppress_traffic_to_dut = False
    await env.run(LATENCY + 20)
    assert int(dut.accept_messages.value) == 1
    assert STATUS.get(env.status(), "session_confirmed") == 1


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def far_number_with_ready(dut):
    """Link-up uses the expected number of the block pair that also brought the far ready."""
    env = await start(dut, far=FarEnd(expected_seq=0x155))
    env.suppress_traffic_to_dut = True
    await env.wait_state(CHECK, 8 * BLOCK_PERIOD)
    env.far_block_override = Block(CHECK, 0, 0xF, 0x155, 0)
    await env.run(2 * BLOCK_PERIOD)
    assert env.dut_state == CHECK
    assert Block.unpack(int(dut.local_param.value)).ready == 1

    # The far end's number changes in the same blocks that first report ready
    env.far_block_override = Block(CHECK, 1, 0xF, 0x2AA, 0)
    await env.wait_state(UP, 3 * BLOCK_PERIOD)
    await env.run(2)
    assert env.link_ups == [(env.link_ups[0][0], 0x2AA)], env.link_ups


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def check_timeout(dut):
    """A check that never passes returns to lock at the training time-out, with a retrain pulse."""
    env = await start(dut)
    env.config["train_timeout"] = 5000
    env.apply_config()
    # Every flit arrives bad, so neither check passes
    env.flit_error_rate = 1.0
    env.far.train_timeout = 10**9
    await env.wait_state(EXCHANGE, 6 * BLOCK_PERIOD)
    exchange_time = env.now
    await env.wait_state(CHECK, 6 * BLOCK_PERIOD)
    await env.wait_state(LOCK, 6000)
    elapsed = env.now - exchange_time
    assert 5000 <= elapsed <= 5004, elapsed
    assert env.retrain_pulses[-1] == (env.now, LOCK)
    assert not env.events_with("retrain")
    assert not env.link_ups

    # Exchange time-out: the far end is stuck in lock with nothing usable
    env2 = Env(dut)
    env2.config["train_timeout"] = 3000
    await env2.reset()
    env2.far.allowed = 0xF
    env2.far_rx.dead = 0xF
    await env2.wait_state(EXCHANGE, 8 * BLOCK_PERIOD)
    start_time = env2.now
    await env2.wait_state(LOCK, 4000)
    assert 3000 <= env2.now - start_time <= 3004


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def check_sees_far_lock(dut):
    """A side in check goes back to lock once two far blocks show lock, well before its time-out."""
    env = await start(dut)
    env.flit_error_rate = 1.0
    env.far.train_timeout = 10**9
    await env.wait_state(CHECK, 12 * BLOCK_PERIOD)
    mark = env.now
    env.far_rx.dead = 0xF
    env.far.enter(LOCK)
    await env.wait_state(LOCK, 4 * BLOCK_PERIOD)
    assert env.now - mark <= 3 * BLOCK_PERIOD + 16, env.now - mark
    assert not env.link_ups


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def check_after_late_far_lock(dut):
    """The far end locks late and spends one block period in exchange. Its earlier lock blocks
    agreed, but that state is older than the DUT's check, so the DUT goes from check to up."""
    env = await start(dut)
    env.far_rx.dead = 0xF
    await env.wait_state(EXCHANGE, 6 * BLOCK_PERIOD)
    await env.run(3 * BLOCK_PERIOD)
    assert env.dut_state == EXCHANGE and env.far.state == LOCK

    # The far lanes come good just after its own block, so it sends exactly one exchange block
    good_phase = (FAR_BLOCK_PHASE + 280) % BLOCK_PERIOD
    release = (good_phase - LOCK_CYCLES - 1) % BLOCK_PERIOD
    await env.run(BLOCK_PERIOD, until=lambda: env.now % BLOCK_PERIOD == release)
    env.far_rx.dead = 0
    mark = env.now
    await bring_up(env, limit=8 * BLOCK_PERIOD)
    far_states = [block.state for when, block in env.far_blocks if when > mark]
    names = [STATE_NAMES[state] for state in far_states]
    assert far_states.count(EXCHANGE) == 1, names
    assert far_states[far_states.index(EXCHANGE) - 1 : far_states.index(EXCHANGE) + 2] == [LOCK, EXCHANGE, CHECK], names
    states = env.states_since(mark)
    assert states == [CHECK, UP], [STATE_NAMES[state] for state in states]
    assert len(env.link_ups) == 1


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def exchange_lane_loss(dut):
    """In exchange the loss of some frozen lanes is ignored. The loss of all of them, or a degrade
    mark on one, returns to lock."""
    env = await start(dut)
    env.config["degrade_window"] = 20000
    env.config["degrade_threshold"] = 100
    env.apply_config()
    # The far end never locks, so the DUT waits in exchange
    env.far_rx.dead = 0xF
    await env.wait_state(EXCHANGE, 4 * BLOCK_PERIOD)
    assert Block.unpack(int(dut.local_param.value)).lane_good == 0xF

    env.dut_rx.dead = 0b1101
    await env.run(2 * BLOCK_PERIOD)
    assert env.dut_state == EXCHANGE, STATE_NAMES[env.dut_state]
    mark = env.now
    env.dut_rx.dead = 0xF
    await env.wait_state(LOCK, 4)
    assert env.now - mark <= 3, env.now - mark

    env.dut_rx.dead = 0
    await env.wait_state(EXCHANGE, 4 * BLOCK_PERIOD)
    assert not env.events_with("degrade")
    for _ in range(13):
        env.block_errors = 0b0010
        await env.run(3)
    await env.wait_state(LOCK, 10)
    assert STATUS.get(env.status(), "lane_degraded") == 0b0010
    assert len(env.events_with("degrade")) == 1
    await env.wait_state(EXCHANGE, 6 * BLOCK_PERIOD)
    assert Block.unpack(int(dut.local_param.value)).lane_good == 0b1101


async def expect_retrain(env, trigger, label):
    mark = env.now
    trigger()
    reached = await env.run(3 * BLOCK_PERIOD, until=lambda: env.dut_state == RETRAIN)
    assert reached, f"{label}: no retrain"
    entry = env.now
    await env.wait_state(LOCK, RETRAIN_CYCLES + 10)
    assert env.now - entry == RETRAIN_CYCLES, f"{label}: retrain lasted {env.now - entry}"
    assert [when for when, state in env.retrain_pulses if when >= mark] == [entry]
    assert len([t for t in env.events_with("retrain") if t >= mark]) == 1
    await bring_up(env, limit=30 * BLOCK_PERIOD)


@cocotb.test(timeout_time=WATCHDOG_MS * 3, timeout_unit="ms")
async def retrain_triggers(dut):
    """Escalation, a lost active lane, the far end retraining and a software request each retrain."""
    env = await start(dut, far=FarEnd(expected_seq=100))
    await bring_up(env)

    # A software retrain request while not up is ignored
    await expect_retrain(env, lambda: env.pulse("escalate"), "escalate")
    assert env.link_ups[-1][1] == 100

    env.far.expected_seq = 222
    await expect_retrain(env, lambda: env.pulse("retrain_request"), "software")
    assert env.link_ups[-1][1] == 222

    def lose_lane():
        env.dut_rx.dead = 0b0100

    await expect_retrain(env, lose_lane, "lane lost")
    check_maps(env, WIDTH_X2, (0, 1), (0, 1))
    env.dut_rx.dead = 0

    await expect_retrain(env, env.far.force_retrain, "far retrain")

    # Retrain request outside up: the restart waits in lock for the hold buffer
    env.hold_empty = 0
    env.pulse("link_restart")
    await env.run(2)
    assert env.dut_state == LOCK
    env.pulse("retrain_request")
    await env.run(50)
    assert env.dut_state == LOCK
    assert RETRAIN not in env.states_since(env.now - 50)
    env.hold_empty = 1
    await bring_up(env, limit=30 * BLOCK_PERIOD)


@cocotb.test(timeout_time=WATCHDOG_MS * 2, timeout_unit="ms")
async def degrade(dut):
    """Corrected bytes and block errors over the window mark a lane bad and retrain narrower."""
    env = await start(dut)
    env.config["degrade_window"] = 4000
    env.config["degrade_threshold"] = 100
    env.apply_config()
    await bring_up(env)

    # Exactly the threshold in one window does not trip
    window_marks = env.now
    env.corrected = [0b01_00_11_00] * 33 + [0b00_00_01_00]
    await env.run(40)
    env.block_errors = 0
    await env.run(5000)
    assert not env.events_with("degrade")
    assert STATUS.get(env.status(), "lane_degraded") == 0

    # 101 bytes on lane 1 within a window trips it
    mark = env.now
    env.corrected = [0b00_00_11_00] * 33 + [0b00_00_10_00]
    await env.run(60)
    assert env.events_with("degrade")[-1] >= mark
    assert STATUS.get(env.status(), "lane_degraded") == 0b0010
    await env.wait_state(RETRAIN, 10)
    await env.wait_state(EXCHANGE, 8 * BLOCK_PERIOD)
    assert Block.unpack(int(dut.local_param.value)).lane_good == 0b1101
    await bring_up(env, limit=30 * BLOCK_PERIOD)
    check_maps(env, WIDTH_X2, (0, 1), (2, 3))

    # Thirteen block errors (104) on lane 3 mark it too, retraining to x1
    mark = env.now
    for _ in range(13):
        env.block_errors = 0b1000
        await env.run(3)
    await env.run(10)
    assert STATUS.get(env.status(), "lane_degraded") == 0b1010
    assert len(env.events_with("degrade")) == 2
    await env.wait_state(EXCHANGE, 8 * BLOCK_PERIOD)
    assert Block.unpack(int(dut.local_param.value)).lane_good == 0b0101
    await bring_up(env, limit=30 * BLOCK_PERIOD)
    check_maps(env, WIDTH_X1, (0,), (0,))
    assert window_marks < mark

    # A restart clears the marks
    env.pulse("link_restart")
    await env.run(3)
    assert STATUS.get(env.status(), "lane_degraded") == 0
    await bring_up(env, limit=30 * BLOCK_PERIOD)
    check_maps(env, WIDTH_X4, (0, 1, 2, 3), (0, 1, 2, 3))


@cocotb.test(timeout_time=WATCHDOG_MS * 2, timeout_unit="ms")
async def fatal_and_restart(dut):
    """A fatal cause puts the link in failed until a restart, which ends the session."""
    env = await start(dut)
    await bring_up(env)
    env.fatal = 0b00100
    await env.wait_state(FAILED, 5)
    assert int(dut.tx_mode.value) == TX_MODE_FILLER and int(dut.tx_lane_enable.value) == 0xF
    assert int(dut.rx_enable.value) == 0
    await env.run(3000)
    assert env.dut_state == FAILED

    # Restart: lock at once, the session ends once the hold buffer is empty
    env.hold_empty = 0
    mark = env.now
    env.pulse("link_restart")
    await env.run(3)
    assert env.dut_state == LOCK
    assert env.retrain_pulses[-1][0] > mark
    await env.run(3 * BLOCK_PERIOD)
    assert env.dut_state == LOCK, "training went on before the session ended"
    assert not env.session_ends
    env.pulse("link_restart")  # a restart in progress: no further effect
    await env.run(5)
    env.hold_empty = 1
    await env.run(2)
    assert [state for _, state in env.session_ends] == [LOCK]
    assert len(env.events_with("session_end")) == 1
    assert env.fatal == 0
    await env.wait_state(EXCHANGE, 3 * BLOCK_PERIOD)
    assert len(env.session_ends) == 1
    await bring_up(env, limit=40 * BLOCK_PERIOD)

    # A fatal error in the cycle of a restart: the restart wins
    env.hold_empty = 0
    env.fatal = 0b00001
    env.pulse("link_restart")
    await env.run(3)
    assert env.dut_state == LOCK
    await env.run(200)
    assert env.dut_state == LOCK
    env.hold_empty = 1
    await env.run(100)
    assert env.dut_state != FAILED
    assert FAILED not in env.states_since(env.now - 300)
    await bring_up(env, limit=40 * BLOCK_PERIOD)


@cocotb.test(timeout_time=WATCHDOG_MS * 2, timeout_unit="ms")
async def restart_in_lock(dut):
    """A restart in lock keeps the side in lock, also in the first cycle of a lock. With no session
    it ends none, and with a session kept across a retrain it ends that session once."""
    env = await start(dut)
    env.dut_rx.dead = 0xF
    env.far_rx.dead = 0xF

    # In the first cycle of lock after reset, so the flush of the restart follows that of the entry
    env.pulse("link_restart")
    await env.run(4)
    assert env.dut_state == LOCK
    entry = env.transitions[-1][0]
    assert env.retrain_pulses == [(entry, LOCK), (entry + 1, LOCK)], env.retrain_pulses

    # In a lock that has lasted, with no session
    await env.run(3 * BLOCK_PERIOD)
    mark = env.now
    env.pulse("link_restart")
    await env.run(3 * BLOCK_PERIOD)
    assert env.states_since(entry) == [LOCK]
    assert [state for when, state in env.retrain_pulses if when > mark] == [LOCK]
    assert [state for _, state in env.session_ends] == [LOCK, LOCK]
    assert not env.events_with("session_end") and not env.events_with("retrain")
    env.dut_rx.dead = 0
    env.far_rx.dead = 0
    await bring_up(env, limit=30 * BLOCK_PERIOD)
    assert len(env.session_ends) == 2 and not env.events

    # In the lock after a retrain, which keeps the session until the restart ends it
    env.dut_rx.dead = 0xF
    env.far_rx.dead = 0xF
    await env.wait_state(RETRAIN, 4 * BLOCK_PERIOD)
    await env.wait_state(LOCK, RETRAIN_CYCLES + 10)
    await env.run(500)
    assert STATUS.get(env.status(), "session") == 1
    mark = env.now
    env.pulse("link_restart")
    await env.run(3 * BLOCK_PERIOD)
    assert env.states_since(mark) == []
    assert [state for when, state in env.session_ends if when > mark] == [LOCK]
    assert [when for when in env.events_with("session_end") if when > mark] == [env.session_ends[-1][0]]
    assert len(env.events_with("retrain")) == 1
    env.dut_rx.dead = 0
    env.far_rx.dead = 0
    await bring_up(env, limit=40 * BLOCK_PERIOD)
    assert len(env.session_ends) == 3


@cocotb.test(timeout_time=WATCHDOG_MS * 2, timeout_unit="ms")
async def disable_and_reset(dut):
    """Clearing the enable goes to disabled at once and counts as a restart; reset under traffic."""
    env = await start(dut)
    await bring_up(env)
    env.config["link_enable"] = 0
    env.apply_config()
    await env.run(2)
    assert env.dut_state == DISABLED
    assert int(dut.tx_lane_enable.value) == 0 and int(dut.tx_mode.value) == TX_MODE_OFF
    await env.run(500)
    env.config["link_enable"] = 1
    env.apply_config()
    await env.run(2)
    assert env.dut_state == LOCK
    await env.run(100)
    assert [state for _, state in env.session_ends] == [LOCK]
    await bring_up(env, limit=40 * BLOCK_PERIOD)

    # Reset in the middle of up; the first cycles after reset are ordinary
    env.rst_n = 0
    await env.run(4)
    assert int(dut.tx_lane_enable.value) == 0 and int(dut.link_up.value) == 0
    env.rst_n = 1
    await env.run(1)
    await env.run(1)
    assert env.dut_state == LOCK
    assert STATUS.get(env.status(), "session") == 0
    await bring_up(env, limit=40 * BLOCK_PERIOD)


@cocotb.test(timeout_time=WATCHDOG_MS * 4, timeout_unit="ms")
async def random_disturbances(dut):
    """Random lane drops, flit errors, escalations and far retrains; the link always comes back."""
    rng = random.Random(4242)
    env = await start(dut, seed=99)
    await bring_up(env, limit=30 * BLOCK_PERIOD)
    for round_index in range(6):
        choice = rng.choice(["lane", "errors", "escalate", "far", "request", "restart"])
        if choice == "lane":
            env.dut_rx.dead = 1 << rng.randrange(4)
        elif choice == "errors":
            env.flit_error_rate = 0.2
        elif choice == "escalate":
            env.pulse("escalate")
        elif choice == "far":
            env.far.force_retrain()
        elif choice == "request":
            env.pulse("retrain_request")
        else:
            env.pulse("link_restart")
        await env.run(rng.randrange(200, 3000))
        env.flit_error_rate = 0.0
        await bring_up(env, limit=40 * BLOCK_PERIOD)
        env.dut_rx.dead = 0
        # link_up pulses match entries into up
        ups = [when for when, state in env.transitions if state == UP]
        assert [when for when, _ in env.link_ups] == ups, round_index
    assert all(state in (LOCK, EXCHANGE) for _, state in env.session_ends)


def unit_files(unit):
    # The unit list holds only the unit's own files, after the package here
    listing = rtl_root() / unit / f"um_{unit}.f"
    return [f"{unit}/{name}" for name in listing.read_text().split()]


# Receive masks of different widths, with a far end that leaves check on two lock blocks and
# lanes that drop as soon as their transmitter idles them
NARROW_MASK_CASES = [
    "exchange_lane_loss",
    "exchange_waits_for_allowed_lanes",
    "reversed_lanes",
    "widths_differ",
    "retrain_triggers",
    "degrade",
    "random_disturbances",
]


def run_cases(name, testcase):
    return run(
        name=name,
        toplevel="um_link_manager_tb",
        rtl=["um_pkg.sv", "if/um_lane_status_if.sv", "if/um_rx_status_if.sv", "if/um_alarm_if.sv", "if/um_link_status_if.sv"] + unit_files("link_manager"),
        sources=[
            "dv/tests/unit/link_manager/um_link_manager_tb.sv",
            "dv/checkers/um_reset_seen.sv",
            "dv/checkers/um_link_manager_checker.sv",
        ],
        testcase=testcase,
    )


def test_link_manager():
    run_cases(
        "control_link_manager",
        [
            "bring_up_x4",
            "far_reset",
            "side_without_session_waits",
            "exchange_ignores_training_blocks",
            "exchange_forgets_lock_blocks",
            "new_session_confirmation",
            "far_number_with_ready",
            "check_timeout",
            "check_sees_far_lock",
            "check_after_late_far_lock",
            "fatal_and_restart",
            "restart_in_lock",
            "disable_and_reset",
        ],
    )


def test_link_manager_narrow_masks():
    run_cases("control_link_manager_narrow", NARROW_MASK_CASES)


if __name__ == "__main__":
    pytest.main([__file__])
