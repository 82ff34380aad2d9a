"""Receive throughput when the far end keeps to one class across segment boundaries."""

import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import modelpath  # noqa: E402,F401

from env import REG_IRQ_STATUS, REG_OCCUPANCY, Env, TestFailure  # noqa: E402
from model.flit import KIND_ACK, KIND_GOBACK, KIND_NAK, TYPE_IDLE, TYPE_PAYLOAD, LinkControl, build_flit  # noqa: E402
from model.framing import CODE_PAD, CODE_PAUSE, CODE_START, Record, place_directory  # noqa: E402
from model.lanes import BLOCK_PERIOD, AlignBlock, keystream_words, stripe  # noqa: E402
from model.replay import at_or_after, seq_add, seq_diff  # noqa: E402
from test_top import SEED  # noqa: E402

SIZE = int(os.environ.get("UM_SEGMENT_SIZE", "64"))
LATENCY = 20
# The far end acts on link control this many cycles after the last word of its flit arrives
REACTION = 40
WARM = 1000
# bytes each class's source offers in one run
RUN_BYTES = 2048
WINDOW = 4000
RAW_BYTES_PER_CYCLE = 4 * 8
TARGET = 0.90
WORDS_PER_FLIT = 8
ROW_DWORDS = 8
RETRY_FLITS = 64
REPLAY_TIMEOUT = 1024
ROUND_TRIP = 160
IRQ_HOLD_OVERFLOW = 1 << 10
PAD = Record(0, CODE_PAD)
PAUSE = Record(0, CODE_PAUSE)


class SetupError(TestFailure):
    pass


def last_dword(records):
    return 58 - (records + 3) // 4


def rows(dwords):
    return -(-dwords // ROW_DWORDS)


class Encoder:
    """Packs 4-class message streams into payload flits. Each class's source offers a run of RUN_BYTES of
    messages, refilled once another class is being sent. At every segment boundary the encoder stays
    on the class it is on while that class has a message and credit for it, and goes round robin
    otherwise. A message is started only with credit for all its rows. It pauses only where a message
    cannot end in the flit it fills, and pads only when nothing can follow."""

    def __init__(self, rng, size):
        self.rng = rng
        self.dwords = size // 4
        self.run = max(1, RUN_BYTES // size)
        self.supply = True
        self.extra = None  # class allowed one more message while draining
        self.waiting = [deque() for _ in range(4)]  # messages made and not yet started
        self.left = [self.run] * 4  # messages left in each class's run
        self.current = None  # (class, dwords, dwords sent) of the open segment
        self.paused = {}
        self.last_class = 0
        self.rows = [0] * 4
        self.boundaries = 0
        self.same_class = 0
        self.classes = set()

    def _message(self, msg_class, index):
        queue = self.waiting[msg_class]
        while len(queue) <= index:
            queue.append(self.rng.randbytes(4 * self.dwords))
        return queue[index]

    def _can_start(self, state, msg_class, on_class):
        if state["starts"] >= state["max_starts"]:
            return False
        if self.supply:
            if not state["left"][msg_class] and msg_class != on_class:
                state["left"][msg_class] = self.run
            if not state["left"][msg_class]:
                return False
        elif not (self.extra == msg_class and not state["taken"][msg_class]):
            return False
        return state["rows"][msg_class] >= rows(self.dwords)

    def _start(self, state, msg_class):
        message = self._message(msg_class, state["taken"][msg_class])
        state["taken"][msg_class] += 1
        state["starts"] += 1
        state["left"][msg_class] = max(0, state["left"][msg_class] - 1)
        state["rows"][msg_class] -= rows(self.dwords)
        state["started"].append((msg_class, message))
        dwords = [int.from_bytes(message[4 * i : 4 * i + 4], "little") for i in range(self.dwords)]
        return (msg_class, dwords, 0)

    def _choose(self, state, msg_class):
        for step in range(4):
            candidate = (msg_class + step) % 4
            if self._can_start(state, candidate, msg_class):
                return candidate
        return None

    def build(self):
        """(records, payload dwords, started messages) of the next payload flit, or None. Where the
        first choice cannot be encoded, fewer messages are started in the flit."""
        for max_starts in range(15, -1, -1):
            built = self._build(max_starts)
            if built is not None:
                return built
        if not self.supply and not self.idle:
            self.extra = (self.current or next(iter(self.paused.values())))[0]
        return None

    def _build(self, max_starts):
        state = {
            "taken": [0] * 4,
            "rows": list(self.rows),
            "left": list(self.left),
            "started": [],
            "starts": 0,
            "max_starts": max_starts,
        }
        paused = dict(self.paused)
        current = self.current
        records = []
        data = []
        boundaries = 0
        same = 0
        if current is None:
            if paused:
                current = paused.pop(min(paused))
            else:
                msg_class = self._choose(state, self.last_class)
                if msg_class is None:
                    return None
                current = self._start(state, msg_class)
            records.append(Record(current[0], CODE_START))
        open_segment = False
        while True:
            msg_class, dwords, sent = current
            remaining = len(dwords) - sent
            count = len(records)
            first = len(data)
            end = first + remaining - 1
            if count + 1 <= 15 and end <= last_dword(count + 1):
                if end == last_dword(count + 1):
                    data += dwords[sent:]
                    records.append(Record(0, end))
                    break
                following = self._choose(state, msg_class)
                if following is not None:
                    data += dwords[sent:]
                    records.append(Record(following, end))
                    boundaries += 1
                    same += following == msg_class
                    current = self._start(state, following)
                    continue
                if count + 2 <= 15 and end < last_dword(count + 2):
                    data += dwords[sent:]
                    records += [Record(0, end), PAD]
                    break
            elif end > last_dword(count) and first <= last_dword(count):
                take = last_dword(count) - first + 1
                data += dwords[sent : sent + take]
                current = (msg_class, dwords, sent + take)
                open_segment = True
                break
            # the message cannot end here, so it pauses at the last dword of the flit
            pause_at = last_dword(count + 2)
            if count + 2 <= 15 and first <= pause_at < end:
                data += dwords[sent : sent + pause_at - first + 1]
                records += [PAUSE, Record(0, pause_at)]
                paused[msg_class] = (msg_class, dwords, sent + pause_at - first + 1)
                break
            return None

        self.rows = state["rows"]
        self.left = state["left"]
        for msg_class in range(4):
            for _ in range(state["taken"][msg_class]):
                self.waiting[msg_class].popleft()
        if state["started"]:
            self.extra = None
            self.last_class = state["started"][-1][0]
            self.classes |= {msg_class for msg_class, _ in state["started"]}
        self.current = current if open_segment else None
        self.paused = paused
        self.boundaries += boundaries
        self.same_class += same
        return records, place_directory(records, data), state["started"]

    @property
    def idle(self):
        return self.current is None and not self.paused


class FarEnd:
    """Takes over B's transmit lanes at a flit boundary once the link is up at x4 and sends A payload
    flits of its own encoding, with B's blocks, B's sequence numbers, B's ACK and credit counters, and
    the transmitter rules for A's ACKs, NAKs and credits. A sees one far end throughout."""

    def __init__(self, env, size):
        self.env = env
        self.encoder = Encoder(random.Random(SEED + 741), size)
        self.active = False
        self.armed = False
        self.block_cycle = None
        self.blocks = None
        self.last_control = None
        # transmitter
        self.acked = 0
        self.next_seq = 0
        self.retry = {}
        self.selective = deque()
        self.replayed_at = {}
        self.goback_from = None
        self.goback_next = None
        self.timer_start = None
        self.inbox = deque()
        # credits granted by A: last counter seen per class
        self.counters = [0] * 4
        self.lane_words = None
        self.flits = {"payload": 0, "replay": 0, "idle": 0}
        self.a_payload = 0

    # before the takeover
    def watch_b(self, words, cycle):
        if AlignBlock.valid(words[0]):
            block = AlignBlock.decode(words[0])
            self.block_cycle = cycle
            if block.state == 4 and block.session:
                self.blocks = tuple(words)

    def watch_b_flit(self, monitor, info):
        parsed = info["parsed"]
        if not self.active and parsed.flit_type in (TYPE_IDLE, TYPE_PAYLOAD):
            self.last_control = parsed.link_control
            self.next_seq = parsed.seq if parsed.flit_type == TYPE_IDLE else seq_add(parsed.seq, 1)

    def watch_a_flit(self, monitor, info):
        """A's link control, taken in REACTION cycles after the flit's last word reaches the far end."""
        parsed = info["parsed"]
        if parsed.flit_type not in (TYPE_IDLE, TYPE_PAYLOAD):
            return
        if parsed.flit_type == TYPE_PAYLOAD:
            self.a_payload += 1
        self.inbox.append((info["cycles"][-1] + LATENCY + REACTION, parsed.link_control))

    def ready(self):
        return self.blocks is not None and self.last_control is not None and self.block_cycle is not None

    # transmitter rules
    def _free_to(self, number):
        while self.acked != number:
            self.retry.pop(self.acked, None)
            self.acked = seq_add(self.acked, 1)
        self.selective = deque(s for s in self.selective if at_or_after(s, self.acked))
        if self.goback_next is not None and not at_or_after(self.goback_next, self.acked):
            self.goback_next = self.acked if self.acked != self.next_seq else None

    def _take(self, control, now):
        for msg_class in range(4):
            step = (control.credits[msg_class] - self.counters[msg_class]) % 32
            self.counters[msg_class] = control.credits[msg_class]
            self.encoder.rows[msg_class] += ROW_DWORDS * step
        outstanding = seq_diff(self.next_seq, self.acked)
        distance = seq_diff(control.seq, self.acked)
        if control.kind == KIND_ACK and distance < outstanding:
            self._free_to(seq_add(control.seq, 1))
            self.timer_start = now
        elif control.kind == KIND_NAK and distance < outstanding:
            recent = self.replayed_at.get(control.seq)
            in_goback = self.goback_next is not None and seq_diff(control.seq, self.goback_next) < seq_diff(
                self.next_seq, self.goback_next
            )
            if control.seq not in self.selective and not in_goback and (recent is None or now - recent >= ROUND_TRIP):
                self.selective.append(control.seq)
        elif control.kind == KIND_GOBACK and distance < outstanding:
            if not (self.goback_next is not None and self.goback_from == control.seq):
                self._free_to(control.seq)
                self._goback(control.seq, now)

    def _goback(self, seq, now):
        self.goback_from = seq
        self.goback_next = seq if seq != self.next_seq else None
        self.selective = deque(s for s in self.selective if not at_or_after(s, seq))
        self.timer_start = now

    def _control(self):
        last = self.last_control
        return LinkControl(KIND_ACK, last.seq, last.credits)

    def _next_flit(self, now):
        while self.inbox and self.inbox[0][0] <= now:
            self._take(self.inbox.popleft()[1], now)
        outstanding = seq_diff(self.next_seq, self.acked)
        if outstanding and self.timer_start is not None and now - self.timer_start >= REPLAY_TIMEOUT:
            self._goback(self.acked, now)
        control = self._control()
        seq = None
        if self.goback_next is not None:
            seq = self.goback_next
            following = seq_add(seq, 1)
            self.goback_next = following if following != self.next_seq else None
        elif self.selective:
            seq = self.selective.popleft()
        if seq is not None:
            records, payload = self.retry[seq]
            self.replayed_at[seq] = now
            self.flits["replay"] += 1
            return build_flit(seq, TYPE_PAYLOAD, control, payload, len(records))
        if outstanding < RETRY_FLITS:
            built = self.encoder.build()
            if built is not None:
                records, payload, started = built
                seq = self.next_seq
                self.retry[seq] = (records, payload)
                self.next_seq = seq_add(seq, 1)
                if not outstanding:
                    self.timer_start = now
                for msg_class, message in started:
                    self.env.b.sent[msg_class].append(message)
                    self.env.b.queued[msg_class] += 1
                self.flits["payload"] += 1
                return build_flit(seq, TYPE_PAYLOAD, control, payload, len(records))
        self.flits["idle"] += 1
        return build_flit(self.next_seq, TYPE_IDLE, control)

    def words(self, cycle):
        """The four lane words of the far end in channel cycle `cycle`."""
        position = (cycle - self.block_cycle) % BLOCK_PERIOD
        if position == 0:
            return self.blocks
        index = position - 1
        offset = index % WORDS_PER_FLIT
        if offset == 0:
            self.lane_words = stripe(self._next_flit(cycle), 4)
        return tuple(self.lane_words[lane][offset] ^ keystream_words(lane)[index] for lane in range(4))

    def slot_start(self, cycle):
        position = (cycle - self.block_cycle) % BLOCK_PERIOD
        return position != 0 and (position - 1) % WORDS_PER_FLIT == 0


class FarEndEnv(Env):
    """The pair environment with B's transmit lanes handed to a FarEnd from a flit boundary on."""

    far = None

    async def _channel_loop(self):
        dut = self.dut
        a, b = self.a, self.b
        last_a = (None, None, None)
        last_b = (None, None, None)
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.max_cycles is not None and self.cycle > self.max_cycles:
                self.fail(f"watchdog: {self.max_cycles} cycles")
                raise TestFailure(f"watchdog: test still running after {self.max_cycles} cycles")
            a_data = a.tx_data.value.to_unsigned()
            a_idle = a.tx_idle.value.to_unsigned()
            a_words = tuple((a_data >> (64 * lane)) & 0xFFFFFFFFFFFFFFFF for lane in range(4))
            cycle = self.ab.push(a_words, a_idle)
            self.mon_ab.observe(a_words, a_idle, cycle)
            out = self.ab.pop()
            far = self.far
            if far is not None and not far.active and far.armed and far.slot_start(self.ba.cycle):
                far.active = True
            if far is not None and far.active:
                b_words = far.words(self.ba.cycle)
                b_idle = 0
            else:
                b_data = b.tx_data.value.to_unsigned()
                b_idle = b.tx_idle.value.to_unsigned()
                b_words = tuple((b_data >> (64 * lane)) & 0xFFFFFFFFFFFFFFFF for lane in range(4))
                if far is not None:
                    far.watch_b(b_words, self.ba.cycle)
            cycle = self.ba.push(b_words, b_idle)
            self.mon_ba.observe(b_words, b_idle, cycle)
            back = self.ba.pop()
            last_b = self._drive(b, out, last_b)
            last_a = self._drive(a, back, last_a)


def delivered_in(side, begin, end):
    return sum(n for cycle, n in side.delivered_bytes if begin < cycle <= end)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def same_class_segments(dut):
    """Clean x4 with 20 cycles of channel latency each way and A's outputs always ready. Once the link
    is up, a Python far end takes over B's transmit lanes and sends SIZE-byte messages on all four
    classes, staying at every segment boundary on the class it is on while that class has data and
    credit, so most windows of A's unpacker hold the end of one message and the start of the next of
    the same class. A must keep up: no hold buffer overflow, no go-back NAK, at least 90% of the raw
    x4 bandwidth delivered as message bytes, and every message intact and in order."""
    env = FarEndEnv(dut, mode="pair", seed=SEED + 740, latency=LATENCY)
    far = FarEnd(env, SIZE)
    env.far = far
    env.mon_ab.policies.append(far.watch_a_flit)
    env.mon_ba.policies.append(far.watch_b_flit)
    await env.start(max_cycles=90_000)
    took = await env.wait_up_both(limit=40_000)
    for side in (env.a, env.b):
        status = await side.status()
        if (status["tx_width"], status["rx_width"]) != (4, 4):
            raise SetupError(f"setup: {side.name} is up at tx x{status['tx_width']} rx x{status['rx_width']}, not x4")
    waited = 0
    while not far.ready():
        if waited > 2 * BLOCK_PERIOD:
            raise SetupError("setup: no up block or idle flit from B to take over from")
        await env.cycles(16)
        waited += 16
    far.armed = True
    while not far.active:
        await env.cycles(1)
    # B's transmit lanes are no longer used, and B is held in reset from here on
    await FallingEdge(dut.clk)
    env.b.rst_n.value = 0
    env.in_reset[env.b.name] = True
    dut._log.info(f"link up after {took} cycles, far end sends from cycle {env.cycle} (B's next number {far.next_seq})")

    before = await env.a.counters()
    await env.cycles(WARM)
    begin = env.cycle
    flits_before = dict(far.flits)
    await env.cycles(WINDOW)
    end = env.cycle
    sent = {name: far.flits[name] - flits_before[name] for name in far.flits}
    share = delivered_in(env.a, begin, end) / (RAW_BYTES_PER_CYCLE * (end - begin))
    held = (await env.a.read(REG_OCCUPANCY)) >> 8 & 0x3F
    after = await env.a.counters()
    irq = await env.a.read(REG_IRQ_STATUS)

    far.encoder.supply = False
    await env.drain(limit=30_000)
    delta = {name: after[name] - before[name] for name in after}
    encoder = far.encoder
    dut._log.info(
        f"{SIZE}-byte messages: {100 * share:.1f}% of raw x4 delivered in {end - begin} cycles, in which the far "
        f"end sent {sent['payload']} new payload flits, {sent['replay']} replays and {sent['idle']} idle flits; "
        f"{encoder.same_class} of {encoder.boundaries} segment boundaries on one class; A held {held} flits at "
        f"the end of the window, HOLD_OVERFLOWS "
        f"{delta['HOLD_OVERFLOWS']} GOBACKS_SENT {delta['GOBACKS_SENT']} NAKS_SENT {delta['NAKS_SENT']}, "
        f"IRQ_STATUS {irq:#x}"
    )
    if encoder.same_class < encoder.boundaries // 2 or len(encoder.classes) != 4:
        raise SetupError(
            f"setup: {encoder.same_class} of {encoder.boundaries} boundaries stayed on one class, classes "
            f"{sorted(encoder.classes)} sent"
        )
    if far.a_payload:
        raise SetupError(f"setup: A sent {far.a_payload} payload flits")
    if delta["HOLD_OVERFLOWS"]:
        env.fail(f"A counts {delta['HOLD_OVERFLOWS']} hold buffer overflows on a clean link")
    if irq & IRQ_HOLD_OVERFLOW:
        env.fail("A's IRQ_STATUS.HOLD_OVERFLOW is set on a clean link")
    if delta["GOBACKS_SENT"] or env.mon_ab.counts["gobacks"]:
        env.fail(
            f"A sent {env.mon_ab.counts['gobacks']} go-back NAKs on a clean link (GOBACKS_SENT {delta['GOBACKS_SENT']})"
        )
    if share < TARGET:
        env.fail(f"{100 * share:.1f}% of raw x4 delivered with {SIZE}-byte messages, below the 90% target")
    dut._log.info(env.summary())
    env.check()


@pytest.mark.parametrize("size", [64, 128, 512])
def test_same_class_segments(size):
    from test_top import PAIR_SOURCES, run_top

    run_top(
        "top_pair",
        "um_pair_tb",
        PAIR_SOURCES,
        "same_class_segments",
        {"UM_SEGMENT_SIZE": str(size)},
        test_module="test_same_class_segments",
    )
