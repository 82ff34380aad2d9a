"""Ingress crossing in front of the packer's port register: smoke runs and the plan's cases."""

import random
from collections import deque

import cocotb
import cocotb.utils
import pytest
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from cocotb_run import run

SEED = 3107
CORE_PERIOD_PS = 12500
PORT_PERIODS_PS = {40: 25000, 80: 12500, 160: 6250}
BEAT_BITS = 256
KEEP_BITS = 32
FULL_KEEP = (1 << KEEP_BITS) - 1
ABORT_KEEP = FULL_KEEP - 1
ROWS_PLENTY = 255
# The port may take a beat at its first four edges after a core reset edge or a session fall
OPEN_EDGES = 4
WATCHDOG_US = 1000
# Valid flag of the port register in the voted port state
ENTRY_VALID_BIT = 1 << 3
MARKER_OWED_BIT = 1 << 1


def beat_parity(data):
    parity = 0
    for group in range(BEAT_BITS // 16):
        parity |= (bin((data >> (16 * group)) & 0xFFFF).count("1") & 1) << group
    return parity


def dword_keep(dwords):
    return (1 << (4 * dwords)) - 1


class Beat:
    def __init__(self, data, keep, last):
        self.data = data
        self.keep = keep
        self.last = last

    def __repr__(self):
        return f"Beat({self.data & 0xFFFF:#06x}.., keep {self.keep:#010x}, last {int(self.last)})"


ABORT_BEAT = Beat(0, ABORT_KEEP, True)


def make_message(rng, beats, tail_dwords=None, bad_middle=None):
    """A message of whole dwords: full middle beats and a prefix of dwords on the last one."""
    if tail_dwords is None:
        tail_dwords = rng.randint(2 if beats == 1 else 1, 8)
    message = []
    for index in range(beats):
        last = index == beats - 1
        keep = dword_keep(tail_dwords) if last else FULL_KEEP
        if index == bad_middle:
            keep = 0x00FF_FFFF
        message.append(Beat(rng.getrandbits(BEAT_BITS), keep, last))
    return message


class Scoreboard:
    """Beats the packer must be offered, from the port's handshakes and the plan's reset rules."""

    def __init__(self):
        self.expected = deque()
        self.source_open = False
        self.lost = False
        self.flushing = False
        self.taken = 0
        self.delivered = 0
        self.aborts = 0
        self.drained = 0

    def take(self, beat):
        self.taken += 1
        if self.flushing:
            # Taken before the port closed, so the flush drops it, and a message left open is
            # drained after the flush
            self.source_open = not beat.last
            self.lost = self.source_open
        elif self.lost:
            self.drained += 1
            if beat.last:
                self.source_open = False
                self.lost = False
        else:
            self.expected.append(beat)
            self.source_open = not beat.last

    def port_reset(self):
        if self.source_open and not self.lost and not self.flushing:
            self.expected.append(ABORT_BEAT)
            self.aborts += 1
        self.source_open = False
        self.lost = False

    def core_reset(self):
        self.expected.clear()
        self.flushing = True
        if self.source_open:
            self.lost = True

    def flush_done(self):
        self.flushing = False

    def deliver(self, data, keep, last, parity):
        assert self.expected, f"beat offered with nothing expected: data {data:#x}"
        wanted = self.expected.popleft()
        assert (data, keep, last) == (wanted.data, wanted.keep, wanted.last), (
            f"beat {self.delivered}: got data {data & 0xFFFF:#06x}.., keep {keep:#010x}, "
            f"last {last}, expected {wanted}")
        assert parity == beat_parity(data), f"beat {self.delivered}: parity {parity:#06x}"
        self.delivered += 1


class Source:
    """AXI4-Stream source that offers queued messages with random gaps."""

    def __init__(self, rng, gap=0.3):
        self.rng = rng
        self.gap = gap
        self.messages = deque()
        self.message = None
        self.index = 0
        self.valid = False
        self.sent_messages = 0
        # Port cycles to wait before offering a beat, by its index in the message
        self.pauses = {}

    def beat(self):
        return self.message[self.index]

    def next_beat(self):
        if self.valid:
            return
        if self.message is None and self.messages:
            self.message = self.messages.popleft()
            self.index = 0
        if self.message is not None and self.pauses.get(self.index, 0):
            self.pauses[self.index] -= 1
            return
        if self.message is not None and self.rng.random() >= self.gap:
            self.valid = True

    def accepted(self):
        self.valid = False
        self.index += 1
        if self.index == len(self.message):
            self.message = None
            self.sent_messages += 1

    def reset(self):
        # The source forgets a message it had started, and keeps one it had not
        self.valid = False
        if self.message is not None and self.index > 0:
            self.message = None

    def idle(self):
        return self.message is None and not self.messages and not self.valid


class Bench:
    def __init__(self, dut, port_mhz, seed, tied=False):
        self.dut = dut
        self.tied = tied
        self.rng = random.Random(seed)
        self.port_period = PORT_PERIODS_PS.get(port_mhz, round(1e6 / port_mhz))
        self.score = Scoreboard()
        self.source = Source(random.Random(seed + 1))
        self.pop_chance = 0.8
        self.rows = ROWS_PLENTY
        self.session = 1
        self.session_end = 0
        self.port_reset_trigger = None
        self.core_reset_trigger = None
        self.port_reset_left = 0
        self.core_reset_left = 0
        self.power_on = True
        self.core_power_on = True
        self.port_edges = 0
        self.session_fall_edge = None
        self.session_before = 0
        self.last_take_edge = None
        self.popped = []
        self.pop_cycles = []
        self.core_cycle = 0
        self.events = {"abort": 0, "drop": 0, "taken": 0, "cancelled": 0}
        self.core_flushes = 0
        self.pending_seen = False
        self.takes_after_reset = []
        self.delivered_at_take = []
        self.reset_end_edge = None
        self.in_reset_cycles = 0

    # Clocks
    async def clock(self, signals, period_ps, seed):
        # Every half period is drawn again, 2% around the nominal
        rng = random.Random(seed)
        half = period_ps // 2
        while True:
            for signal in signals:
                signal.value = 1
            await Timer(int(half * rng.uniform(0.98, 1.02)), unit="ps")
            for signal in signals:
                signal.value = 0
            await Timer(int(half * rng.uniform(0.98, 1.02)), unit="ps")

    async def count_port_edges(self):
        while True:
            await RisingEdge(self.dut.s_clk)
            self.port_edges += 1

    async def watch_session(self):
        while True:
            await RisingEdge(self.dut.clk)
            now = int(self.dut.session.value)
            if self.session_before and not now:
                self.session_fall_edge = self.port_edges
            if now:
                self.session_fall_edge = None
            self.session_before = now

    # Port side
    async def port_driver(self):
        dut = self.dut
        source = self.source
        while True:
            await FallingEdge(dut.s_clk)
            if self.power_on:
                dut.s_rst_n.value = 0
                dut.s_tvalid.value = 0
                continue
            source.next_beat()
            if self.port_reset_left == 0 and self.port_reset_trigger is not None:
                predicate, cycles = self.port_reset_trigger
                if predicate():
                    self.port_reset_trigger = None
                    self.port_reset_left = cycles
                    self.score.port_reset()
            if self.port_reset_left:
                self.port_reset_left -= 1
                dut.s_rst_n.value = 0
                if not self.port_reset_left:
                    source.reset()
                    # The coming edge ends the first cycle after the reset
                    self.reset_end_edge = self.port_edges + 2
                # A source that keeps tvalid high in its reset must not be taken either
                dut.s_tvalid.value = int(self.rng.random() < 0.5) if source.valid else 0
                continue
            dut.s_rst_n.value = 1
            if source.valid:
                beat = source.beat()
                dut.s_tvalid.value = 1
                dut.s_tdata.value = beat.data
                dut.s_tkeep.value = beat.keep
                dut.s_tlast.value = int(beat.last)
            else:
                dut.s_tvalid.value = 0
                dut.s_tdata.value = self.rng.getrandbits(BEAT_BITS)
            await Timer(1, unit="ps")
            if source.valid and int(dut.s_tready.value):
                # Taken at the coming edge
                edge = self.port_edges + 1
                if self.session_fall_edge is not None and not self.score.lost:
                    late = edge - self.session_fall_edge
                    assert late <= OPEN_EDGES, f"beat taken {late} port edges after session end"
                self.last_take_edge = edge
                self.takes_after_reset.append(edge)
                self.delivered_at_take.append(self.score.delivered)
                self.score.take(source.beat())
                source.accepted()

    # Core side
    async def core_driver(self):
        dut = self.dut
        rst_before = 0
        while True:
            await FallingEdge(dut.clk)
            self.core_cycle += 1
            rst_n = 1
            if self.core_power_on:
                rst_n = 0
            elif self.core_reset_left:
                self.core_reset_left -= 1
                rst_n = 0
            elif self.core_reset_trigger is not None:
                predicate, cycles = self.core_reset_trigger
                if predicate():
                    self.core_reset_trigger = None
                    self.core_reset_left = cycles - 1
                    rst_n = 0
            if rst_before and not rst_n:
                # The next edge is the reset edge
                self.score.core_reset()
                self.core_flushes += 1
                self.pending_seen = False
            rst_before = rst_n
            dut.rst_n.value = rst_n
            dut.session.value = self.session
            dut.session_end.value = self.session_end
            self.session_end = 0
            dut.rows_available.value = self.rows
            dut.pop.value = int(self.rng.random() < self.pop_chance)
            await Timer(1, unit="ps")
            if not rst_n:
                continue
            pending = int(dut.core_pending.value)
            self.in_reset_cycles += int(dut.core_port_reset.value)
            if pending:
                self.pending_seen = True
            if self.score.flushing and not pending and not self.core_power_on:
                self.score.flush_done()
            assert not int(dut.framing_fault.value), "packer framing fault"
            if int(dut.core_tvalid.value) and int(dut.core_tready.value):
                self.score.deliver(int(dut.core_tdata.value), int(dut.core_tkeep.value),
                                   int(dut.core_tlast.value), int(dut.core_parity.value))
            if int(dut.pop.value) and int(dut.head_valid.value):
                self.popped.append((int(dut.head_data.value), int(dut.head_last.value),
                                    int(dut.head_aborted.value)))
                self.pop_cycles.append(self.core_cycle)
            self.events["abort"] += int(dut.abort_event.value)
            self.events["drop"] += int(dut.drop_event.value)
            self.events["taken"] += int(dut.message_taken.value)
            self.events["cancelled"] += int(dut.message_cancelled.value)

    async def start(self, late_port_ns=0, ones=False):
        """Power-on. With late_port_ns the port clock first ticks that long after rst_n rises,
        and with ones the port side's state and register start at all ones."""
        dut = self.dut
        for signal in (dut.clk, dut.s_clk, dut.rst_n, dut.s_rst_n, dut.s_tvalid, dut.session,
                       dut.session_end, dut.pop):
            signal.value = 0
        dut.rows_available.value = self.rows
        dut.s_tdata.value = 0
        dut.s_tkeep.value = 0
        dut.s_tlast.value = 0
        await Timer(1, unit="ns")
        if ones:
            crossing = dut.u_crossing
            for handle in (crossing.u_port_state.copy0_q, crossing.u_port_state.copy1_q,
                           crossing.u_port_state.copy2_q, crossing.port_entry_q):
                handle.value = (1 << len(handle)) - 1
        if self.tied:
            # One clock drives both sides, which the crossing must still take as asynchronous
            cocotb.start_soon(self.clock([dut.clk, dut.s_clk], CORE_PERIOD_PS,
                                         self.rng.getrandbits(32)))
        else:
            cocotb.start_soon(self.clock([dut.clk], CORE_PERIOD_PS, self.rng.getrandbits(32)))
            if not late_port_ns:
                cocotb.start_soon(self.clock([dut.s_clk], self.port_period,
                                             self.rng.getrandbits(32)))
        cocotb.start_soon(self.count_port_edges())
        cocotb.start_soon(self.watch_session())
        cocotb.start_soon(self.port_driver())
        cocotb.start_soon(self.core_driver())
        # Power-on: rst_n low for four core cycles, and the port reset held from the first port
        # edge through the fourth port edge after the reset edge and for a few cycles more
        self.score.core_reset()
        for _ in range(4):
            await FallingEdge(dut.clk)
        if late_port_ns:
            self.core_power_on = False
            await Timer(late_port_ns, unit="ns")
            assert int(dut.core_pending.value), "flush done without the port"
            cocotb.start_soon(self.clock([dut.s_clk], self.port_period, self.rng.getrandbits(32)))
        for _ in range(6):
            await FallingEdge(dut.s_clk)
        self.core_power_on = False
        self.power_on = False
        await self.until(lambda: not self.score.flushing, "power-on flush")

    async def until(self, predicate, what, limit_ns=20000):
        waited = 0
        while not predicate():
            await Timer(100, unit="ns")
            waited += 100
            assert waited < limit_ns, f"timed out waiting for {what}"

    async def port_cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.s_clk)

    async def settle(self, limit_ns=60000):
        """Waits until every queued message is sent and every expected beat is offered."""
        self.session = 1
        self.rows = ROWS_PLENTY
        self.pop_chance = 0.8
        await self.until(lambda: self.source.idle() and not self.score.expected
                         and not self.score.flushing and self.port_reset_left == 0,
                         "the expected beats", limit_ns)
        await self.port_cycles(8)
        assert not self.score.expected, f"{len(self.score.expected)} beats not offered"
        # The packer's queue empties too, so that its entries can be compared
        self.pop_chance = 1.0
        await self.until(lambda: not int(self.dut.head_valid.value)
                         and not int(self.dut.core_tvalid.value), "the packer's queue")
        for _ in range(4):
            await FallingEdge(self.dut.clk)


async def random_traffic(bench, cycles, resets=True):
    rng = bench.rng
    for _ in range(cycles // 20):
        while len(bench.source.messages) < 3:
            bench.source.messages.append(make_message(rng, rng.choice([1, 2, 3, 4, 5, 8, 16])))
        await bench.port_cycles(20)
        if resets and rng.random() < 0.15 and bench.port_reset_trigger is None:
            bench.port_reset_trigger = (lambda: True, rng.choice([1, 2, 4, 7]))
        if resets and rng.random() < 0.08 and bench.core_reset_trigger is None:
            bench.core_reset_trigger = (lambda: True, rng.choice([1, 1, 2, 3, 6]))
        if rng.random() < 0.05:
            bench.session = 0
            bench.session_end = 1
            await bench.port_cycles(rng.randint(5, 30))
            bench.session = 1
        bench.pop_chance = rng.choice([0.1, 0.5, 0.9, 1.0])


async def smoke(dut, port_mhz, seed, cycles=6000, tied=False):
    bench = Bench(dut, port_mhz, seed, tied)
    await bench.start()
    await random_traffic(bench, cycles)
    await bench.settle()
    score = bench.score
    dut._log.info(f"{port_mhz} MHz: {score.taken} taken, {score.delivered} offered, "
                  f"{score.aborts} abort beats, {score.drained} drained, "
                  f"{bench.core_flushes} core resets, events {bench.events}")
    assert score.delivered > 200, f"only {score.delivered} beats offered"
    assert score.aborts > 0, "no port reset cut an open message"
    assert score.drained > 0, "no drain after a flush"
    assert bench.events["abort"] >= score.aborts - bench.core_flushes
    assert int(dut.u_crossing.u_checker.window_edges.value) > 0, "closing bound never judged"
    assert bench.in_reset_cycles > 0, "IN_RESET never seen"


# Directed cases, each at 40, 80 and 160 MHz

async def directed_start(dut, port_mhz, seed):
    bench = Bench(dut, port_mhz, seed)
    bench.source.gap = 0.0
    await bench.start()
    return bench


def taken_in_message(source, message, count):
    return lambda: source.message is message and source.index == count and source.valid


async def case_port_reset_cuts_message(dut, port_mhz, seed, cut_at):
    """Case 1: beats 0 and 1 of a 4-beat message are taken, and the port reset falls while beat
    2 (cut_at 2) or the TLAST beat (cut_at 3) is offered. Case 2 (cut_at 4): it falls in the
    cycle after the TLAST beat was taken."""
    bench = await directed_start(dut, port_mhz, seed)
    source = bench.source
    first = make_message(bench.rng, 4)
    second = make_message(bench.rng, 3)
    if cut_at == 3:
        # Beat 2 waits, so that beats 0 and 1 are the ones taken when TLAST is offered
        source.gap = 0.0
    source.messages.extend([first, second])
    if cut_at < 4:
        if cut_at == 3:
            bench.port_reset_trigger = (
                lambda: source.message is first and source.index == 2 and source.valid, 2)
            # Skip beat 2 by replacing it with the TLAST beat of the same message
            first[2] = first[3]
            del first[3]
        else:
            bench.port_reset_trigger = (taken_in_message(source, first, cut_at), 2)
    else:
        bench.port_reset_trigger = (lambda: source.sent_messages == 1 and source.index == 0
                                    and bench.last_take_edge == bench.port_edges, 2)
        source.gap = 0.0
    await bench.until(lambda: bench.port_reset_trigger is None, "the port reset")
    await bench.settle()
    expected_aborts = 0 if cut_at == 4 else 1
    if cut_at == 4:
        # The source had no message open and offers the next one in the first cycle after the
        # reset, and with room and a session the port takes it there
        assert bench.reset_end_edge in bench.takes_after_reset, "first cycle after the reset missed"
    assert bench.score.aborts == expected_aborts
    assert bench.events["abort"] == expected_aborts, f"packer events {bench.events}"
    # The second message reaches the packer whole
    tail = [entry[0] for entry in bench.popped[-len(second):]]
    assert tail == [beat.data for beat in second], "second message not delivered whole"


async def case_01_reset_with_beat_offered(dut, port_mhz):
    await case_port_reset_cuts_message(dut, port_mhz, SEED + 100 + port_mhz, cut_at=2)


async def case_01_reset_with_tlast_offered(dut, port_mhz):
    await case_port_reset_cuts_message(dut, port_mhz, SEED + 200 + port_mhz, cut_at=3)


async def case_02_reset_after_tlast(dut, port_mhz):
    await case_port_reset_cuts_message(dut, port_mhz, SEED + 300 + port_mhz, cut_at=4)


async def case_03_marker_waits_for_room(dut, port_mhz):
    """The FIFO is full and the packer waits for credit when the port is reset. The marker waits
    for room, so tready stays low after the reset until the packer takes a beat."""
    bench = await directed_start(dut, port_mhz, SEED + 400 + port_mhz)
    source = bench.source
    bench.rows = 0
    first = make_message(bench.rng, 16)
    second = make_message(bench.rng, 2)
    source.messages.extend([first, second])
    # Wait for the FIFO and the port register to fill, with beat 9 offered and not taken
    await bench.until(lambda: source.message is first and source.index >= 9
                      and int(dut.s_tready.value) == 0, "a full FIFO")
    await bench.port_cycles(20)
    held = source.index
    bench.port_reset_trigger = (lambda: True, 3)
    await bench.until(lambda: bench.port_reset_trigger is None and bench.port_reset_left == 0,
                      "the port reset")
    takes_before = bench.score.taken
    await bench.port_cycles(40)
    assert bench.score.taken == takes_before, "a beat was taken ahead of the marker"
    assert bench.score.delivered == 0
    bench.rows = ROWS_PLENTY
    await bench.settle()
    assert bench.score.aborts == 1 and bench.events["abort"] == 1, f"events {bench.events}"
    assert held >= 9, f"only {held} beats held"


async def core_reset_mid_message(dut, port_mhz, seed, port_reset=None):
    """Case 5: rst_n falls in the middle of a 16-beat message. The port takes at most four more
    beats, and after the flush it discards the rest of the message up to TLAST, with no session
    yet. With port_reset "after_flush" (case 15) the port reset ends the drain, and with
    "during_flush" (case 26) it cancels the drain. The next message waits for the session."""
    bench = await directed_start(dut, port_mhz, seed)
    source = bench.source
    bench.source.gap = 0.2
    first = make_message(bench.rng, 16)
    second = make_message(bench.rng, 4)
    source.messages.extend([first, second])
    bench.core_reset_trigger = (lambda: source.message is first and source.index >= 3, 3)
    await bench.until(lambda: bench.core_reset_trigger is None, "the core reset")
    # A core reset ends the session, and the link takes a while to confirm the next one
    bench.session = 0
    reset_edge = bench.port_edges
    if port_reset == "during_flush":
        await bench.port_cycles(2)
        bench.port_reset_trigger = (lambda: True, 4)
    elif port_reset == "after_flush":
        await bench.until(lambda: not bench.score.flushing, "the flush")
        await bench.until(lambda: bench.score.drained >= 1, "the drain")
        bench.port_reset_trigger = (lambda: True, 2)
    await bench.until(lambda: not bench.score.flushing and not bench.score.lost
                      and bench.port_reset_left == 0 and bench.port_reset_trigger is None,
                      "the end of the drain")
    taken = bench.score.taken
    await bench.port_cycles(40)
    assert bench.score.taken == taken, "a beat was taken without a session"
    await bench.settle()
    late = [edge - reset_edge for edge in bench.takes_after_reset if edge > reset_edge]
    dut._log.info(f"takes after the reset edge at port edges {late[:8]}")
    assert bench.events["abort"] == 0, f"events {bench.events}"
    if port_reset is None:
        assert bench.score.drained > 0, "no beat drained"
    if port_reset == "during_flush":
        assert bench.score.drained == 0, "drained after a port reset in the flush"
    tail = [entry[0] for entry in bench.popped[-len(second):]]
    assert tail == [beat.data for beat in second], "next message not delivered whole"


async def case_05_core_reset_mid_message(dut, port_mhz):
    await core_reset_mid_message(dut, port_mhz, SEED + 500 + port_mhz)


async def case_15_port_reset_ends_drain(dut, port_mhz):
    await core_reset_mid_message(dut, port_mhz, SEED + 1500 + port_mhz, port_reset="after_flush")


async def case_26_port_reset_during_flush(dut, port_mhz):
    await core_reset_mid_message(dut, port_mhz, SEED + 2600 + port_mhz, port_reset="during_flush")


async def case_07_one_cycle_core_reset(dut, port_mhz):
    """rst_n is low for one core cycle. The flush still runs and the traffic resumes."""
    bench = await directed_start(dut, port_mhz, SEED + 700 + port_mhz)
    source = bench.source
    for _ in range(4):
        source.messages.append(make_message(bench.rng, 3))
    bench.core_reset_trigger = (lambda: source.sent_messages >= 1, 1)
    await bench.until(lambda: bench.core_reset_trigger is None, "the core reset")
    await bench.until(lambda: bench.pending_seen, "the flush bit")
    await bench.settle()
    assert bench.core_flushes == 1
    assert bench.score.delivered > 0


async def case_12_session_end_with_messages_waiting(dut, port_mhz):
    """A session ends while messages wait in the FIFO. The packer drains only the message it had
    open, and the others are sent in the next session."""
    bench = await directed_start(dut, port_mhz, SEED + 1200 + port_mhz)
    source = bench.source
    bench.pop_chance = 0.0
    # Three beats of the first message reach the packer's queue, and the rest waits with the
    # other messages in the output register and the FIFO
    first = make_message(bench.rng, 6)
    waiting = [make_message(bench.rng, 2), make_message(bench.rng, 3)]
    source.messages.extend([first] + waiting)
    await bench.until(source.idle, "the messages to be taken")
    await bench.port_cycles(20)
    bench.session = 0
    bench.session_end = 1
    await bench.port_cycles(30)
    bench.session = 1
    await bench.settle()
    wanted = [beat.data for message in waiting for beat in message]
    got = [entry[0] for entry in bench.popped[-len(wanted):]]
    assert got == wanted, "waiting messages not sent in the next session"
    assert bench.events["abort"] == 0, f"events {bench.events}"


async def case_13_marker_during_session_drain(dut, port_mhz):
    """The packer drains a source at a session end, and a marker follows. The abort beat ends
    the drain and no abort is counted."""
    bench = await directed_start(dut, port_mhz, SEED + 1300 + port_mhz)
    source = bench.source
    bench.pop_chance = 0.0
    first = make_message(bench.rng, 20)
    second = make_message(bench.rng, 2)
    source.messages.extend([first, second])
    await bench.until(lambda: source.message is first and source.index >= 6, "the first beats")
    bench.session = 0
    bench.session_end = 1
    await bench.port_cycles(6)
    bench.port_reset_trigger = (lambda: True, 2)
    await bench.port_cycles(20)
    bench.session = 1
    await bench.settle()
    assert bench.score.aborts == 1
    assert bench.events["abort"] == 0, f"events {bench.events}"
    tail = [entry[0] for entry in bench.popped[-len(second):]]
    assert tail == [beat.data for beat in second], "next message not delivered whole"


async def case_14_port_reset_after_packer_abort(dut, port_mhz):
    """The packer has aborted a message for a middle beat whose TKEEP is not all ones, and the
    port is reset before the source's TLAST. The abort beat ends the discard, and nothing more
    is counted."""
    bench = await directed_start(dut, port_mhz, SEED + 1400 + port_mhz)
    source = bench.source
    first = make_message(bench.rng, 8, bad_middle=2)
    second = make_message(bench.rng, 3)
    source.messages.extend([first, second])
    bench.port_reset_trigger = (taken_in_message(source, first, 5), 2)
    await bench.until(lambda: bench.port_reset_trigger is None, "the port reset")
    await bench.settle()
    assert bench.score.aborts == 1
    assert bench.events["abort"] == 1, f"events {bench.events}"
    tail = [entry[0] for entry in bench.popped[-len(second):]]
    assert tail == [beat.data for beat in second], "next message not delivered whole"


async def register_at_port_reset(dut, port_mhz, seed, cut_open, full):
    """A port reset in the cycle after a beat was taken, so the beat waits in the port register
    through the reset. Without TLAST (cut_open) the register's beat reaches the packer ahead of
    the abort beat, and with TLAST the message is delivered. With the FIFO full (full) the
    register holds a ninth beat, which needs one read to move, and a marker behind it a second
    one, so tready stays low until the packer has taken that many beats."""
    bench = await directed_start(dut, port_mhz, seed)
    source = bench.source
    crossing = dut.u_crossing
    beats = (12 if cut_open else 9) if full else 4
    first = make_message(bench.rng, beats)
    second = make_message(bench.rng, 3)
    seen = {}

    def note_register():
        seen["entry_valid"] = int(crossing.port_state_q.value) & ENTRY_VALID_BIT
        return True

    if full:
        bench.rows = 0
        source.messages.append(first)
        await bench.until(lambda: not int(dut.s_tready.value) and int(crossing.write_full.value)
                          and int(crossing.port_state_q.value) & ENTRY_VALID_BIT, "a full FIFO")
        await bench.port_cycles(10)
        assert bench.score.taken == 9, f"{bench.score.taken} beats held"
        bench.port_reset_trigger = (note_register, 2)
    else:
        source.messages.append(first)

        def after_take():
            if cut_open and not (source.message is first and source.index == 2):
                return False
            if not cut_open and source.sent_messages != 1:
                return False
            return bench.last_take_edge == bench.port_edges and note_register()

        bench.port_reset_trigger = (after_take, 2)
    await bench.until(lambda: bench.port_reset_trigger is None and bench.port_reset_left == 0,
                      "the port reset")
    assert seen["entry_valid"], "the port register was empty at the reset"
    takes = len(bench.takes_after_reset)
    delivered = bench.score.delivered
    source.messages.append(second)
    bench.rows = ROWS_PLENTY
    await bench.settle()
    if full:
        reads = bench.delivered_at_take[takes] - delivered
        wanted = 2 if cut_open else 1
        assert reads >= wanted, f"beat taken after {reads} reads, the reset held {beats} beats"
    aborts = int(cut_open)
    assert bench.score.aborts == aborts and bench.events["abort"] == aborts, f"{bench.events}"
    data = [entry[0] for entry in bench.popped]
    if cut_open:
        held = bench.score.taken - len(second)
        assert data[:held] == [beat.data for beat in first[:held]], "held beats out of order"
        assert bench.popped[held][2], "no abort beat behind the held beats"
    else:
        assert data[:beats] == [beat.data for beat in first], "message not delivered whole"
    assert data[-len(second):] == [beat.data for beat in second], "next message not whole"


async def case_01_open_beat_in_register(dut, port_mhz):
    await register_at_port_reset(dut, port_mhz, SEED + 1700 + port_mhz, True, False)


async def case_02_last_beat_in_register(dut, port_mhz):
    await register_at_port_reset(dut, port_mhz, SEED + 1710 + port_mhz, False, False)


async def case_03_open_beat_in_register_fifo_full(dut, port_mhz):
    await register_at_port_reset(dut, port_mhz, SEED + 1720 + port_mhz, True, True)


async def case_03_last_beat_in_register_fifo_full(dut, port_mhz):
    await register_at_port_reset(dut, port_mhz, SEED + 1730 + port_mhz, False, True)


async def count_zero_takes(dut, counts):
    """Counts beats taken in a cycle in which the port side zeroes its state."""
    crossing = dut.u_crossing
    while True:
        await FallingEdge(dut.s_clk)
        await Timer(2, unit="ps")
        if int(dut.s_tvalid.value) and int(dut.s_tready.value) and int(crossing.port_zero.value):
            counts["zero_takes"] += 1


async def case_29_core_reset_source_never_waits(dut, port_mhz):
    """rst_n falls while the source offers a beat in every cycle. The beat taken in the first
    cycle in which the port side sees the flush goes with the flush, with or without TLAST, and
    the first message after each flush reaches the packer whole."""
    bench = await directed_start(dut, port_mhz, SEED + 1800 + port_mhz)
    source = bench.source
    counts = {"zero_takes": 0}
    cocotb.start_soon(count_zero_takes(dut, counts))
    for round_index in range(8):
        beats = 16 if round_index % 2 == 0 else bench.rng.randint(1, 3)
        while len(source.messages) < 6:
            source.messages.append(make_message(bench.rng, beats))
        cut = bench.score.taken + bench.rng.randint(1, 12)
        flushes = bench.core_flushes
        bench.core_reset_trigger = (lambda cut=cut: bench.score.taken >= cut, 3)
        await bench.until(lambda: bench.core_flushes > flushes, "the core reset")
        await bench.until(lambda: not bench.score.flushing, "the flush")
        await bench.port_cycles(bench.rng.randint(20, 60))
    source.messages.clear()
    after = make_message(bench.rng, 4)
    source.messages.append(after)
    await bench.settle()
    dut._log.info(f"{counts['zero_takes']} beats taken in a cycle of port_zero")
    assert counts["zero_takes"] >= 1, f"only {counts['zero_takes']} beats taken in a zero cycle"
    tail = [entry[0] for entry in bench.popped[-len(after):]]
    assert tail == [beat.data for beat in after], "next message not delivered whole"
    assert bench.events["abort"] == 0, f"events {bench.events}"


async def power_on_register_ones(dut, port_mhz):
    """The port side's state and port register start at all ones, valid flag and marker bit
    included, with the port clock running from power-on. Nothing is offered before the first
    flush is done, and no marker is written or dropped."""
    bench = Bench(dut, port_mhz, SEED + 1850 + port_mhz)
    await bench.start(ones=True)
    assert bench.score.delivered == 0
    await random_traffic(bench, 600, resets=False)
    await bench.settle()
    assert bench.score.delivered > 20
    assert bench.score.aborts == 0 and bench.events["abort"] == 0, f"events {bench.events}"


async def case_28_ninth_beat_after_pause(dut, port_mhz):
    """The packer waits for credit and the source pauses before one of beats 6 to 9. The port
    register still counts as room while it is empty, so the crossing ends up holding nine beats
    whatever the pause."""
    bench = await directed_start(dut, port_mhz, SEED + 1900 + port_mhz)
    source = bench.source
    for index in (6, 7, 8, 9):
        for pause in (1, 2, 3):
            taken = bench.score.taken
            bench.rows = 0
            source.pauses = {index: pause}
            source.messages.append(make_message(bench.rng, 12))
            await bench.until(lambda: source.message is not None and source.index >= 8
                              and not int(dut.s_tready.value), "the crossing full")
            await bench.port_cycles(40)
            held = bench.score.taken - taken
            assert held == 9, f"{held} beats held with a pause of {pause} before beat {index}"
            bench.rows = ROWS_PLENTY
            await bench.settle()


async def case_26_port_reset_before_flush_seen(dut, port_mhz):
    """A port reset that starts with the core reset, before the port side sees the flush, and
    lasts until the flush is pending there, while the source has a message open. The reset owes
    a marker, the first flush cycle after it forgets the marker, and none is written."""
    bench = await directed_start(dut, port_mhz, SEED + 2500 + port_mhz)
    source = bench.source
    crossing = dut.u_crossing
    seen = {"owed": 0, "loads": 0}

    async def watch():
        while True:
            await FallingEdge(dut.s_clk)
            await Timer(2, unit="ps")
            seen["owed"] += bool(int(crossing.port_state_q.value) & MARKER_OWED_BIT)
            seen["loads"] += int(crossing.marker_load.value)

    first = make_message(bench.rng, 16)
    second = make_message(bench.rng, 4)
    source.messages.extend([first, second])
    cocotb.start_soon(watch())

    def cut():
        if source.message is first and source.index >= 3:
            bench.port_reset_trigger = (lambda: True, 12)
            return True
        return False

    bench.core_reset_trigger = (cut, 1)
    await bench.until(lambda: bench.core_reset_trigger is None, "the core reset")
    await bench.settle()
    assert seen["owed"] > 0, "the port reset owed no marker"
    assert seen["loads"] == 0, "a marker was written"
    tail = [entry[0] for entry in bench.popped[-len(second):]]
    assert tail == [beat.data for beat in second], "next message not delivered whole"
    assert bench.events["abort"] == 0, f"events {bench.events}"


async def latency(dut, port_mhz):
    """Single beats through an idle crossing. Each is handed to the packer one port cycle and two
    to three core cycles after its handshake at the port, or four with a late first stage."""
    bench = Bench(dut, port_mhz, SEED + 2100 + port_mhz)
    bench.source.gap = 0.0
    bench.pop_chance = 1.0
    await bench.start()
    bench.pop_chance = 1.0
    taken = {}
    handed = {}

    async def stamp(clock, valid, ready, data, times):
        while True:
            await FallingEdge(clock)
            await Timer(2, unit="ps")
            beat = int(data.value) if int(valid.value) and int(ready.value) else None
            await RisingEdge(clock)
            if beat is not None:
                times[beat] = cocotb.utils.get_sim_time("ps")

    cocotb.start_soon(stamp(dut.s_clk, dut.s_tvalid, dut.s_tready, dut.s_tdata, taken))
    cocotb.start_soon(stamp(dut.clk, dut.core_tvalid, dut.core_tready, dut.core_tdata, handed))
    late = "um_plain" not in cocotb.plusargs
    for _ in range(40):
        message = make_message(bench.rng, 1)
        bench.source.messages.append(message)
        await bench.until(lambda: message[0].data in handed, "the beat handed over")
        await bench.port_cycles(bench.rng.randint(1, 4))
    # Edges drift by up to 2% of the interval with the clocks' jitter
    lowest = (bench.port_period + 2 * CORE_PERIOD_PS) * 0.97
    highest = (bench.port_period + (4 if late else 3) * CORE_PERIOD_PS) * 1.03
    spans = [handed[data] - taken[data] for data in handed]
    dut._log.info(f"{port_mhz} MHz port: {min(spans) / 1000:.2f} to {max(spans) / 1000:.2f} ns "
                  f"from the port to the packer, bounds {lowest / 1000:.2f} to "
                  f"{highest / 1000:.2f} ns")
    assert lowest < min(spans) and max(spans) < highest


async def rate(dut, port_mhz):
    """Beats per core cycle with a source that never waits and a packer that always pops, for
    16-beat messages. Reported, no target."""
    bench = Bench(dut, port_mhz, SEED + 8000 + port_mhz)
    bench.source.gap = 0.0
    bench.pop_chance = 1.0
    await bench.start()
    bench.pop_chance = 1.0
    for _ in range(40):
        bench.source.messages.append(make_message(bench.rng, 16, tail_dwords=8))
    await bench.until(lambda: bench.score.delivered >= 32, "the first messages")
    start_time = cocotb.utils.get_sim_time("ps")
    start_beats = bench.score.delivered
    await bench.until(lambda: bench.score.delivered >= start_beats + 320, "the window", 100000)
    cycles = (cocotb.utils.get_sim_time("ps") - start_time) / CORE_PERIOD_PS
    per_core_cycle = 320 / cycles
    dut._log.info(f"{port_mhz} MHz port: {per_core_cycle:.3f} beats per core cycle, "
                  f"{per_core_cycle * bench.port_period / CORE_PERIOD_PS:.3f} per port cycle")
    bench.source.messages.clear()
    await bench.settle(200000)


# Core cycles from the first to the sixteenth beat of a waiting 512-byte message, fewest with
# plain synchronizers and most with every change one cycle late
LONG_MESSAGE_CYCLES = {40: (21, 26), 50: (18, 22), 60: (16, 20), 68: (16, 18), 80: (16, 17)}


async def long_message(dut, port_mhz, messages=24):
    """A 16-beat message waits with the packer's queue, the FIFO and the port register full, and
    the packer then pops one beat per core cycle. The core cycles from its first to its sixteenth
    beat stay within the stepped range for the port clock."""
    bench = Bench(dut, port_mhz, SEED + 8800 + port_mhz)
    bench.source.gap = 0.0
    await bench.start()
    crossing = dut.u_crossing
    counts = []
    for _ in range(messages):
        bench.pop_chance = 0.0
        message = make_message(bench.rng, 16, tail_dwords=8)
        bench.source.messages.append(message)
        await bench.until(lambda: int(dut.u_packer_ingress.queue_count_q.value) == 3
                          and int(crossing.write_full.value)
                          and int(crossing.port_state_q.value) & ENTRY_VALID_BIT
                          and not int(dut.s_tready.value), "the crossing full")
        await bench.port_cycles(bench.rng.randint(4, 12))
        bench.pop_chance = 1.0
        await bench.until(lambda: any(entry[0] == message[-1].data for entry in bench.popped),
                          "the message popped")
        data = [entry[0] for entry in bench.popped]
        first = data.index(message[0].data)
        assert data[first:first + 16] == [beat.data for beat in message]
        counts.append(bench.pop_cycles[first + 15] - bench.pop_cycles[first] + 1)
    mean = sum(counts) / len(counts)
    dut._log.info(f"{port_mhz} MHz port: 16 beats in {min(counts)} to {max(counts)} core cycles, "
                  f"mean {mean:.2f}, over {len(counts)} messages")
    fewest, most = LONG_MESSAGE_CYCLES[port_mhz]
    assert fewest <= min(counts) and max(counts) <= most, f"counts {counts}"


for long_mhz in LONG_MESSAGE_CYCLES:
    async def long_test(dut, port_mhz=long_mhz):
        await long_message(dut, port_mhz)

    long_test.__name__ = long_test.__qualname__ = f"long_message_at_{long_mhz}"
    long_test.__doc__ = long_message.__doc__
    globals()[long_test.__name__] = cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")(
        long_test)


async def late_port_clock(dut, port_mhz):
    """The port clock first ticks 1 us after rst_n rises, and the port side's state and register
    start at all ones. The core side waits for the port, nothing is taken or offered before the
    first flush is done, and traffic then flows."""
    bench = Bench(dut, port_mhz, SEED + 7700 + port_mhz)
    await bench.start(late_port_ns=1000, ones=True)
    await random_traffic(bench, 1000, resets=False)
    await bench.settle()
    assert bench.score.delivered > 20


# Upsets: one copy at a time, long gone before the next

def upset_targets(dut):
    crossing = dut.u_crossing
    targets = []
    for state in (crossing.u_port_state, crossing.u_message_open):
        targets += [state.copy0_q, state.copy1_q, state.copy2_q]
    targets += [crossing.session_copy, crossing.port_reset_copy]
    for copy in range(3):
        stage = crossing.g_copy[copy]
        for sync in (stage.u_session_sync, stage.u_port_reset_sync):
            targets += [sync.first_stage, sync.sync_out]
    fifo = crossing.u_fifo
    targets += [fifo.write_copy, fifo.read_copy]
    flush = crossing.u_flush
    targets += [flush.core_copy, flush.port_copy]
    for copy in range(3):
        stage = flush.g_copy[copy]
        for sync in (stage.u_starting_sync, stage.u_request_sync, stage.u_grant_sync,
                     stage.u_done_sync):
            targets += [sync.first_stage, sync.sync_out]
    return targets


async def upsets(dut, rng, count):
    targets = upset_targets(dut)
    for _ in range(count):
        await Timer(rng.randrange(300, 600) * 1000, unit="ps")
        handle = rng.choice(targets)
        width = len(handle)
        if handle._name in ("session_copy", "port_reset_copy"):
            bit = 1 << rng.randrange(3)
        elif handle._name in ("write_copy", "read_copy", "core_copy", "port_copy"):
            # One bit of one copy
            bit = 1 << rng.randrange(width)
        else:
            bit = 1 << rng.randrange(width)
        handle.value = int(handle.value) ^ bit


async def copies(dut, port_mhz):
    bench = Bench(dut, port_mhz, SEED + 9000 + port_mhz)
    await bench.start()
    cocotb.start_soon(upsets(dut, random.Random(SEED + 9100 + port_mhz), 60))
    await random_traffic(bench, 4000)
    await bench.settle()
    assert bench.score.delivered > 100


async def port_register_valid_flipped(dut, port_mhz):
    """One copy of the port register's valid flag flipped either way in mid-traffic, while the
    register holds a beat and while it is empty. The vote keeps the flag, so no beat is written
    twice or lost."""
    bench = Bench(dut, port_mhz, SEED + 2800 + port_mhz)
    await bench.start()
    rng = random.Random(SEED + 2810 + port_mhz)
    state = dut.u_crossing.u_port_state
    copies = [state.copy0_q, state.copy1_q, state.copy2_q]
    flips = {"set": 0, "clear": 0}
    traffic_task = cocotb.start_soon(random_traffic(bench, 1600, resets=False))
    for _ in range(60):
        await bench.port_cycles(rng.randint(3, 20))
        await Timer(bench.port_period // 4, unit="ps")
        held = int(dut.u_crossing.port_state_q.value) & ENTRY_VALID_BIT
        copy = rng.choice(copies)
        copy.value = int(copy.value) ^ ENTRY_VALID_BIT
        flips["clear" if held else "set"] += 1
    await traffic_task
    await bench.settle()
    dut._log.info(f"valid flag copies flipped {flips}")
    assert flips["set"] >= 5 and flips["clear"] >= 5, f"flips {flips}"
    assert bench.score.delivered > 50


def register(case, label):
    """Registers `case` as one cocotb test per port clock, named <case>_<label>_at_<MHz>."""
    for port_mhz in PORT_PERIODS_PS:
        async def test(dut, port_mhz=port_mhz):
            await case(dut, port_mhz)

        name = f"{case.__name__}_{label}_at_{port_mhz}"
        test.__name__ = test.__qualname__ = name
        test.__doc__ = case.__doc__
        globals()[name] = cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")(test)


async def traffic(dut, port_mhz):
    await smoke(dut, port_mhz, SEED + port_mhz)


CONTROL_PARITY_BIT = 272


async def control_parity(dut, port_mhz):
    """A flipped control parity bit of the entry waiting in the port register raises core_fault
    in every cycle in which the entry is at the FIFO's head, and the beat itself still passes."""
    bench = await directed_start(dut, port_mhz, SEED + 9500 + port_mhz)
    bench.rows = 0
    faults = []

    async def count_faults():
        while True:
            await FallingEdge(dut.clk)
            faults.append(int(dut.core_fault.value))

    cocotb.start_soon(count_faults())
    bench.source.messages.append(make_message(bench.rng, 16))
    crossing = dut.u_crossing
    await bench.until(lambda: int(crossing.write_full.value)
                      and int(crossing.port_state_q.value) & 0b1000, "a full FIFO")
    await bench.port_cycles(4)
    assert not any(faults), "fault without an upset"
    entry = crossing.port_entry_q
    entry.value = int(entry.value) ^ (1 << CONTROL_PARITY_BIT)
    held = len(faults)
    await bench.port_cycles(20)
    assert not any(faults[held:]), "fault before the entry reached the head"
    await bench.settle()
    assert sum(faults[held:]) >= 1, "no fault from the port register's entry"


register(traffic, "smoke")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def tied_clocks_smoke_at_80(dut):
    """The port clock is the core clock itself."""
    await smoke(dut, 80, SEED + 80 + 7, tied=True)

for directed in (case_01_reset_with_beat_offered, case_01_reset_with_tlast_offered,
                 case_02_reset_after_tlast, case_03_marker_waits_for_room,
                 case_05_core_reset_mid_message, case_07_one_cycle_core_reset,
                 case_12_session_end_with_messages_waiting, case_13_marker_during_session_drain,
                 case_14_port_reset_after_packer_abort, case_15_port_reset_ends_drain,
                 case_26_port_reset_during_flush, case_01_open_beat_in_register,
                 case_02_last_beat_in_register, case_03_open_beat_in_register_fifo_full,
                 case_03_last_beat_in_register_fifo_full, case_29_core_reset_source_never_waits,
                 power_on_register_ones, case_28_ninth_beat_after_pause,
                 case_26_port_reset_before_flush_seen):
    register(directed, "case")
register(copies, "upsets")
register(control_parity, "upsets")
register(port_register_valid_flipped, "upsets")
register(latency, "delay")
register(rate, "rate")
register(late_port_clock, "case")

RTL = ["um_pkg.sv", "packer/um_packer_pkg.sv", "lib/um_sync.sv", "lib/um_vote_reg.sv",
       "lib/um_async_fifo.sv", "lib/um_port_flush.sv", "ports/um_ingress_crossing.sv",
       "packer/um_packer_ingress.sv"]
SOURCES = ["dv/checkers/um_reset_seen.sv", "dv/checkers/um_async_fifo_checker.sv",
           "dv/checkers/um_port_flush_checker.sv", "dv/checkers/um_ingress_crossing_checker.sv",
           "dv/tests/unit/ports/um_ingress_crossing_tb.sv"]
DEFINES = {"UM_SYNC_RANDOM_DELAY": 1}


def build(testcase, plusargs=()):
    run(name="ingress_crossing", toplevel="um_ingress_crossing_tb", rtl=RTL, sources=SOURCES,
        defines=DEFINES, testcase=testcase, shared=True, plusargs=list(plusargs))


def test_ingress_crossing_smoke():
    build([f"smoke_at_{port_mhz}" for port_mhz in PORT_PERIODS_PS])


@pytest.mark.parametrize("port_mhz", list(PORT_PERIODS_PS))
def test_ingress_crossing_cases(port_mhz):
    build(f"case_at_{port_mhz}")


def test_ingress_crossing_upsets():
    build([f"upsets_at_{port_mhz}" for port_mhz in PORT_PERIODS_PS],
          plusargs=["+um_ingress_upsets", "+um_async_fifo_upsets", "+um_port_flush_upsets"])


def test_ingress_crossing_rate():
    build([f"rate_at_{port_mhz}" for port_mhz in PORT_PERIODS_PS])


def test_ingress_crossing_delay():
    build([f"delay_at_{port_mhz}" for port_mhz in PORT_PERIODS_PS])


def test_ingress_crossing_delay_plain():
    run(name="ingress_crossing_plain", toplevel="um_ingress_crossing_tb", rtl=RTL,
        sources=SOURCES, testcase=[f"delay_at_{port_mhz}" for port_mhz in PORT_PERIODS_PS],
        shared=True, plusargs=["+um_plain"])


def test_ingress_crossing_long_message():
    build([f"long_message_at_{port_mhz}" for port_mhz in LONG_MESSAGE_CYCLES])
