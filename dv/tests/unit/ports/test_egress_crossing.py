"""Egress crossing at port clocks of 40, 80 and 160 MHz: traffic, resets, flushes and upsets."""

import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from cocotb_run import run

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "lib"))
from secded_model import Secded  # noqa: E402

SEED = 2612
WATCHDOG_US = 2000
CORE_PERIOD_PS = 12500
PORT_PERIODS_PS = {"40": 25000, "80": 12500, "160": 6250}

# coded_row_t from bit 0: data check bits, data, metadata check bits, metadata
GROUPS = 4
GROUP_BITS = 64
CHECK_BITS = 8
ROW_DATA = GROUPS * CHECK_BITS
ROW_META_CHECK = ROW_DATA + GROUPS * GROUP_BITS
ROW_META = ROW_META_CHECK + 4
ROW_BITS = ROW_META + 4
META_COLUMNS = [0x7, 0xB, 0xD, 0xE]
POISON_CHECK = 0x7F
# Output register from bit 0: data, dword count, last, TUSER
OUT_LAST = GROUPS * GROUP_BITS + 3
OUT_TUSER = OUT_LAST + 1
# Port state from bit 0: drop count (3 bits), stop, dropping, closing, open, bank, valid
STATE_BITS = 9
STATE_STOP = 3
STATE_VALID = 8
# Syndrome register of a bank: four group syndromes, then the metadata syndrome
SYNDROME_BITS = 36
POINTER_BITS = 3
COPIES = 3
FULL_KEEP = (1 << 32) - 1
# Every row carries its session and its index in the top bits of its data, so the scoreboard
# knows each beat it sees
TAG_EPOCH = 248
TAG_INDEX = 232

SECDED = Secded()


class Row:
    def __init__(self, rng, epoch, index, last, dwords):
        payload = rng.getrandbits(TAG_INDEX)
        self.data = (epoch & 0xFF) << TAG_EPOCH | (index & 0xFFFF) << TAG_INDEX | payload
        self.last = last
        # A count of zero means all eight dwords
        self.dwords = dwords % 8
        self.poisoned = False

    def keep(self):
        return FULL_KEEP if self.dwords == 0 else (1 << (4 * self.dwords)) - 1

    def coded(self):
        check = 0
        for group in range(GROUPS):
            value = (self.data >> (group * GROUP_BITS)) & ((1 << GROUP_BITS) - 1)
            code = SECDED.encode(value)
            if self.poisoned:
                code ^= POISON_CHECK
            check |= code << (group * CHECK_BITS)
        meta = (int(self.last) << 3) | self.dwords
        meta_check = 0
        for bit in range(4):
            if (meta >> bit) & 1:
                meta_check ^= META_COLUMNS[bit]
        return meta << ROW_META | meta_check << ROW_META_CHECK | self.data << ROW_DATA | check


def plan_rows(rng, epoch, count, lengths=(1, 6)):
    """Rows of whole messages, at least `count` of them."""
    rows = []
    while len(rows) < count:
        length = rng.randint(*lengths)
        for beat in range(length):
            last = beat == length - 1
            dwords = rng.randint(1, 8) if last else 8
            rows.append(Row(rng, epoch, len(rows), last, dwords))
    return rows


def message_of(rows, index):
    """First and last row of the message that holds row `index`."""
    first = index
    while first > 0 and not rows[first - 1].last:
        first -= 1
    last = index
    while not rows[last].last:
        last += 1
    return first, last


class Scoreboard:
    """What the sink must see, from the rules for port resets, core resets and the stop."""

    def __init__(self):
        self.epoch = 0
        # The session whose rows land now. Rows of an older session come from before a core
        # reset, which cut their message.
        self.latest = 0
        self.rows = {}
        self.next_index = 0
        self.open = False
        self.cut_by_core = False
        self.expected_drops = 0
        self.delivered = 0
        self.closing_beats = 0
        self.log = []

    def beat(self, data, keep, last, user):
        self.log.append((data, keep, last, user))
        if user:
            assert self.open, "TUSER beat with no message open"
            assert self.cut_by_core, "TUSER beat on a message that no core reset cut"
            assert data == 0 and keep == FULL_KEEP and last, "closing beat is not zero with TLAST"
            self.open = False
            self.cut_by_core = False
            self.closing_beats += 1
            return
        epoch = data >> TAG_EPOCH
        index = (data >> TAG_INDEX) & 0xFFFF
        if epoch != self.epoch:
            assert epoch == (self.epoch + 1) & 0xFF or epoch > self.epoch, \
                f"beat of session {epoch} after session {self.epoch}"
            assert not self.open, "a new session's row joined a message that was not closed"
            self.epoch = epoch
            self.next_index = 0
        assert index == self.next_index, f"row {index} of session {epoch}, expected {self.next_index}"
        row = self.rows[epoch][index]
        assert not row.poisoned, f"poisoned row {index} delivered"
        assert data == row.data, f"row {index} data {data:#x}, expected {row.data:#x}"
        assert keep == row.keep() and last == row.last, f"row {index} keep or last wrong"
        self.next_index += 1
        self.open = not last
        self.cut_by_core = self.open and epoch != self.latest
        self.delivered += 1

    def port_reset(self):
        if self.open and not self.cut_by_core:
            self.expected_drops += 1
            _, last = message_of(self.rows[self.epoch], self.next_index - 1)
            self.next_index = last + 1
        self.open = False
        self.cut_by_core = False

    def core_reset(self):
        if self.open:
            self.cut_by_core = True
        self.expected_drops = 0

    def taken(self):
        """Rows of the latest session that the sink has taken or that a port reset dropped."""
        return self.next_index if self.epoch == self.latest else 0


class Bench:
    def __init__(self, dut, seed, port_period):
        self.dut = dut
        self.rng = random.Random(seed)
        self.port_period = port_period
        self.port_clock_on = True
        self.sb = Scoreboard()
        self.epoch = 0
        self.land_index = 0
        self.land_limit = 0
        self.land_share = 0.8
        self.landed = 0
        self.ready_mode = "random"
        self.ready_share = 0.7
        # Beats the sink still takes in the mode "count"
        self.take_budget = 0
        self.core_reset_left = 0
        self.port_reset_left = 0
        self.drops_seen = 0
        self.stopped_cycles = 0
        self.port_cycle = 0
        self.core_cycle = 0
        self.offered_in_reset = 0

    # Clocks
    async def core_clock(self):
        rng = random.Random(self.rng.random())
        half = CORE_PERIOD_PS // 2
        while True:
            self.dut.clk.value = 1
            await Timer(int(half * rng.uniform(0.98, 1.02)), unit="ps")
            self.dut.clk.value = 0
            await Timer(int(half * rng.uniform(0.98, 1.02)), unit="ps")

    async def port_clock(self):
        rng = random.Random(self.rng.random())
        while True:
            half = self.port_period // 2
            if self.port_clock_on:
                self.dut.m_clk.value = 1
            await Timer(int(half * rng.uniform(0.98, 1.02)), unit="ps")
            self.dut.m_clk.value = 0
            await Timer(int(half * rng.uniform(0.98, 1.02)), unit="ps")

    # Core side: rows land in order, row r in bank r mod 2, at most one word of two rows a cycle
    async def core_side(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.core_cycle += 1
            if self.core_reset_left:
                self.core_reset_left -= 1
                dut.rst_n.value = 0
                dut.bank_write.value = 0
                continue
            dut.rst_n.value = 1
            write = 0
            rows = [0, 0]
            if int(dut.core_run.value):
                if int(dut.core_drop.value):
                    self.drops_seen += 1
                if int(dut.core_stopped.value):
                    self.stopped_cycles += 1
                free = int(dut.bank_free.value)
                free = [free & 7, free >> 3]
                plan = self.sb.rows.get(self.epoch, [])
                index = self.land_index
                if index < self.land_limit and self.rng.random() < self.land_share:
                    bank = index % 2
                    if free[bank]:
                        write |= 1 << bank
                        rows[bank] = plan[index].coded()
                        index += 1
                        if bank == 0 and index < self.land_limit and free[1] and self.rng.random() < 0.6:
                            write |= 2
                            rows[1] = plan[index].coded()
                            index += 1
                self.landed += index - self.land_index
                self.land_index = index
            dut.bank_write.value = write
            dut.bank_row.value = rows[0] | rows[1] << ROW_BITS

    # Sink: reset and ready for the cycle, then the handshake as the next edge will see it
    async def port_side(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.m_clk)
            self.port_cycle += 1
            reset = self.port_reset_left > 0
            if reset:
                self.port_reset_left -= 1
            dut.m_rst_n.value = 0 if reset else 1
            if self.ready_mode == "random":
                ready = int(self.rng.random() < self.ready_share)
            elif self.ready_mode == "count":
                ready = int(self.take_budget > 0)
            else:
                ready = int(self.ready_mode == "high")
            dut.m_tready.value = ready
            await Timer(1, unit="ps")
            valid = int(dut.m_tvalid.value)
            if reset:
                if valid:
                    self.offered_in_reset += 1
                self.sb.port_reset()
            elif valid and ready:
                self.take_budget -= 1
                self.sb.beat(int(dut.m_tdata.value), int(dut.m_tkeep.value), int(dut.m_tlast.value),
                             int(dut.m_tuser.value))

    # Steps
    async def core_cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def port_cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.m_clk)

    def new_epoch(self, rows=400, lengths=(1, 6)):
        self.epoch = (self.epoch + 1) & 0xFF
        self.sb.rows[self.epoch] = plan_rows(self.rng, self.epoch, rows, lengths)
        self.sb.latest = self.epoch
        self.land_index = 0
        self.land_limit = 0

    async def core_reset(self, cycles=3, rows=400, lengths=(1, 6)):
        """rst_n low for `cycles` core cycles from the next falling edge, and a new session's rows."""
        self.core_reset_left = cycles
        await FallingEdge(self.dut.clk)
        self.sb.core_reset()
        self.drops_seen = 0
        self.new_epoch(rows, lengths)
        await self.core_cycles(cycles)

    async def port_reset(self, cycles):
        self.port_reset_left = cycles
        await self.port_cycles(cycles + 1)

    async def wait_run(self, limit=400):
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if int(self.dut.core_run.value) and int(self.dut.u_flush.port_run.value):
                return
        raise AssertionError("the flush did not finish")

    async def wait_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"timed out waiting for {what}")

    async def drain(self, limit=3000):
        """Lands every planned row and waits until the sink has seen them."""
        self.land_limit = len(self.sb.rows[self.epoch])
        self.ready_mode = "random"
        await self.wait_until(
            lambda: self.sb.taken() >= self.land_limit and not self.sb.open, limit * 8, "the sink to take every row")
        await self.core_cycles(20)
        assert self.drops_seen == self.sb.expected_drops, \
            f"{self.drops_seen} drops counted, {self.sb.expected_drops} expected"

    # Upsets
    def flip(self, handle, *bits):
        value = int(handle.value)
        for bit in bits:
            value ^= 1 << bit
        handle.value = value

    def slot_of(self, index):
        """Bank and slot that hold row `index` of this session."""
        bank = index % 2
        storage = self.dut.g_bank[bank].u_fifo.storage
        for slot in range(4):
            value = int(storage[slot].value)
            data = (value >> ROW_DATA) & ((1 << 256) - 1)
            if data >> TAG_EPOCH == self.epoch and (data >> TAG_INDEX) & 0xFFFF == index:
                return bank, slot
        raise AssertionError(f"row {index} is in no slot of bank {bank}")

    def flip_row(self, index, *data_bits):
        bank, slot = self.slot_of(index)
        self.flip(self.dut.g_bank[bank].u_fifo.storage[slot], *[ROW_DATA + bit for bit in data_bits])

    def state_bit(self, bit):
        return int(self.dut.u_port.state.value) >> bit & 1


async def start(dut, seed, period_name, power_on=True, rows=400):
    bench = Bench(dut, seed, PORT_PERIODS_PS[period_name])
    bench.period_name = period_name
    dut.rst_n.value = 0
    dut.m_rst_n.value = 0
    dut.m_tready.value = 0
    dut.bank_write.value = 0
    dut.bank_row.value = 0
    dut.clk.value = 0
    dut.m_clk.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(bench.core_clock())
    cocotb.start_soon(bench.port_clock())
    if power_on:
        # rst_n low for four core cycles, the port reset from the first port edge through the
        # fourth port edge after the reset edge, as the power-on rule asks
        bench.core_reset_left = 4
        bench.port_reset_left = 1000
        cocotb.start_soon(bench.core_side())
        await bench.core_cycles(6)
        await bench.port_cycles(6)
        bench.port_reset_left = 0
        cocotb.start_soon(bench.port_side())
        bench.new_epoch(rows)
        await bench.wait_run()
    return bench


async def restart(bench, period_name, rows=400, lengths=(1, 6)):
    """Moves to another port clock and starts a clean session with a core and a port reset."""
    bench.port_period = PORT_PERIODS_PS[period_name]
    bench.period_name = period_name
    bench.ready_mode = "high"
    bench.stopped_cycles = 0
    bench.port_reset_left = 6
    await bench.core_reset(3, rows, lengths)
    await bench.wait_run()
    await bench.port_cycles(8)
    bench.ready_mode = "random"


async def take(bench, count):
    """The sink takes exactly `count` beats, then holds tready low."""
    bench.take_budget = count
    bench.ready_mode = "count"
    await bench.wait_until(lambda: bench.take_budget <= 0, 4000, "the sink's takes")
    await bench.port_cycles(1)


async def offer_message(bench, rows_taken, message_rows, held_rows=None):
    """Lands rows up to a message of `message_rows` rows and lets the sink take `rows_taken` of
    it. The sink then holds tready low with the next row offered."""
    rows = bench.sb.rows[bench.epoch]
    first = None
    for index in range(bench.land_index, len(rows)):
        start_of = index == 0 or rows[index - 1].last
        if start_of and message_of(rows, index)[1] - index + 1 == message_rows:
            first = index
            break
    assert first is not None, "no message of that length planned"
    bench.land_limit = first
    await take(bench, first - bench.sb.taken())
    bench.land_limit = first + (held_rows if held_rows is not None else message_rows)
    await bench.port_cycles(3)
    await take(bench, rows_taken)
    # Every landed row of the message waits in the banks or the output register
    await bench.core_cycles(16)
    return first


# Traffic at each port clock, with port resets in mid-traffic
async def traffic(dut, period_name, seed):
    bench = await start(dut, seed, period_name)
    bench.land_limit = 300
    for _ in range(12):
        await bench.port_cycles(bench.rng.randrange(30, 120))
        await bench.port_reset(bench.rng.randrange(1, 4))
    await bench.drain()
    assert bench.sb.expected_drops > 0, "no port reset cut a message"
    assert bench.offered_in_reset == 0
    # One core reset in mid-traffic, then the next session whole
    bench.land_limit = 150
    await bench.port_cycles(200)
    await bench.core_reset(3)
    await bench.wait_run()
    await bench.drain()
    assert int(dut.u_checker.checked_rows.value) > 300, "the checker judged few rows"
    assert int(dut.u_checker.closed_edges.value) > 0, "the closed port was never judged"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def traffic_40(dut):
    await traffic(dut, "40", SEED)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def traffic_80(dut):
    await traffic(dut, "80", SEED + 1)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def traffic_160(dut):
    await traffic(dut, "160", SEED + 2)


# Traffic with one upset at a time, each gone or corrected before the next
async def random_upsets(bench, count, stats):
    dut = bench.dut
    rng = random.Random(bench.rng.random())
    flipped_rows = set()
    for _ in range(count):
        await Timer(rng.randrange(80, 250) * 1000, unit="ps")
        await FallingEdge(dut.m_clk)
        await Timer(rng.randrange(1, 1000), unit="ps")
        target = rng.choice(["bank", "bank", "syndrome", "output", "state", "pointer", "sync"])
        copy = rng.randrange(COPIES)
        if target == "bank":
            bank = rng.randrange(2)
            slot = rng.randrange(4)
            handle = dut.g_bank[bank].u_fifo.storage[slot]
            value = int(handle.value)
            data = (value >> ROW_DATA) & ((1 << 256) - 1)
            bit = rng.randrange(ROW_BITS)
            # One flip per row, so no group of a row ever holds two
            tag = data >> TAG_INDEX
            if tag in flipped_rows:
                continue
            flipped_rows.add(tag)
            handle.value = value ^ (1 << bit)
        elif target == "syndrome":
            bench.flip(dut.u_port.syndrome_held, rng.randrange(2 * SYNDROME_BITS))
        elif target == "output":
            bench.flip(getattr(dut.u_port.u_output, f"copy{copy}_q"), rng.randrange(OUT_TUSER + 1))
        elif target == "state":
            bench.flip(dut.u_port.state_copy, copy * STATE_BITS + rng.randrange(STATE_BITS))
        elif target == "pointer":
            fifo = dut.g_bank[rng.randrange(2)].u_fifo
            handle = fifo.read_copy if rng.random() < 0.5 else fifo.write_copy
            bench.flip(handle, copy * POINTER_BITS + rng.randrange(POINTER_BITS))
        else:
            sync = dut.g_copy[copy].u_drop_count_sync
            bench.flip(sync.first_stage if rng.random() < 0.5 else sync.sync_out,
                       rng.randrange(POINTER_BITS))
        stats[target] = stats.get(target, 0) + 1


async def traffic_upsets(dut, period_name, seed):
    bench = await start(dut, seed, period_name, rows=700)
    bench.land_limit = 600
    stats = {}
    upsets = cocotb.start_soon(random_upsets(bench, 200, stats))
    for _ in range(6):
        await bench.port_cycles(bench.rng.randrange(60, 200))
        await bench.port_reset(bench.rng.randrange(1, 3))
    await bench.drain()
    upsets.cancel()
    dut._log.info(f"upsets {stats}")
    assert sum(stats.values()) >= 20, f"only {sum(stats.values())} upsets planted"
    assert bench.stopped_cycles == 0, "a single upset stopped the port"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def traffic_upsets_40(dut):
    await traffic_upsets(dut, "40", SEED + 40)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def traffic_upsets_80(dut):
    await traffic_upsets(dut, "80", SEED + 41)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def traffic_upsets_160(dut):
    await traffic_upsets(dut, "160", SEED + 42)


# Directed cases, each at 40, 80 and 160 MHz in one run
async def each_clock(dut, seed, case, **restart_args):
    bench = await start(dut, seed, "80")
    for name in PORT_PERIODS_PS:
        await restart(bench, name, **restart_args)
        dut._log.info(f"port clock {name} MHz")
        await case(bench)


async def case_port_reset_mid_message(bench):
    # An 8-row message with 3 beats taken, then one with its TLAST beat offered and not taken
    for taken in (3, 7):
        first = await offer_message(bench, taken, 8)
        drops = bench.sb.expected_drops
        await bench.port_reset(2)
        assert bench.sb.expected_drops == drops + 1
        assert bench.sb.taken() == first + 8
        await bench.port_cycles(4)
    await bench.drain()


async def case_port_reset_then_core_reset(bench):
    # The port reset starts the drop, and rst_n ends it before the rest of the message lands
    first = await offer_message(bench, 3, 8, held_rows=5)
    await bench.port_reset(1)
    await bench.port_cycles(6)
    bench.ready_mode = "high"
    await bench.core_reset(1)
    await bench.wait_run()
    closing = bench.sb.closing_beats
    await bench.drain()
    assert bench.sb.closing_beats == closing, "closing beat after the sink's own reset"
    assert first >= 0


async def case_core_reset_held_beat(bench):
    # The sink holds tready low with a middle beat offered through the whole flush
    await offer_message(bench, 1, 4)
    await bench.core_reset(3)
    await bench.wait_run()
    await bench.port_cycles(10)
    assert int(bench.dut.m_tvalid.value) == 1, "the held beat was not kept"
    closing = bench.sb.closing_beats
    bench.ready_mode = "high"
    await bench.port_cycles(3)
    await bench.drain()
    assert bench.sb.closing_beats == closing + 1, "no closing beat after the held beat"


async def case_port_reset_closing_owed(bench):
    # After a core reset the sink has a message open and the flush is done. A port reset while
    # the closing beat is owed behind the held beat, while it is offered, and while a first beat
    # of the next message is held, counts nothing and leaves no beat of the old session.
    for variant in ("owed", "offered", "first_beat_held"):
        await offer_message(bench, 0 if variant == "first_beat_held" else 1, 4)
        closing = bench.sb.closing_beats
        await bench.core_reset(3)
        await bench.wait_run()
        await bench.port_cycles(5)
        if variant == "offered":
            await take(bench, 1)
            assert int(bench.dut.m_tuser.value) == 1, "no closing beat offered"
        assert int(bench.dut.m_tvalid.value) == 1
        await bench.port_reset(2)
        await bench.port_cycles(2)
        assert int(bench.dut.m_tvalid.value) == 0, "a beat of the old session offered"
        await bench.drain()
        assert bench.drops_seen == 0, "the port reset counted a drop"
        assert bench.sb.closing_beats == closing
        await restart(bench, bench.period_name)


async def case_drop_count_then_core_reset(bench):
    # Two drops counted, then a one-cycle core reset: nothing more is counted afterwards
    for _ in range(2):
        await offer_message(bench, 2, 5)
        await bench.port_reset(1)
        await bench.port_cycles(4)
    await bench.core_cycles(30)
    assert bench.drops_seen == 2, f"{bench.drops_seen} drops counted before the reset"
    assert bench.state_bit(0) or bench.state_bit(1), "the port's drop count did not move"
    await bench.core_reset(1)
    await bench.wait_run()
    await bench.core_cycles(40)
    assert bench.drops_seen == 0, "drops counted after the core reset"
    await bench.drain()


async def case_clock_stops(bench):
    # The port clock stops with rows waiting: the banks fill, the free counts reach zero and
    # nothing is lost when the clock returns
    bench.land_limit = 40
    await bench.port_cycles(10)
    bench.port_clock_on = False
    await bench.core_cycles(200)
    assert int(bench.dut.bank_free.value) == 0, "the banks did not fill"
    assert bench.landed >= 8
    bench.port_clock_on = True
    await bench.drain()


async def in_take_cycle(bench):
    """Returns inside the port cycle at whose end the sink takes the offered beat."""
    await FallingEdge(bench.dut.m_clk)
    await Timer(2, unit="ps")
    bench.take_budget = 1
    bench.ready_mode = "count"
    await FallingEdge(bench.dut.m_clk)
    await Timer(2, unit="ps")


async def case_single_upset_waiting(bench):
    # Row 41 waits in bank 1 behind row 40 in the output register, and bit 77 flips. In a
    # second message the bit flips in the port cycle at whose end row 40 is taken, so row 41
    # moves one cycle late.
    for when in ("waiting", "before_take"):
        first = await offer_message(bench, 0, 3)
        held = int(bench.dut.u_checker.held_moves.value)
        if when == "waiting":
            bench.flip_row(first + 1, 77)
            await bench.port_cycles(3)
        else:
            await in_take_cycle(bench)
            bench.flip_row(first + 1, 77)
            await bench.port_cycles(2)
            assert int(bench.dut.u_checker.held_moves.value) > held, "the move was not held"
        bench.ready_mode = "high"
        await bench.wait_until(lambda: bench.sb.taken() >= first + 3, 400, "the message")
    await bench.drain()


async def case_double_upset_stop(bench, port_reset_too=False):
    first = await offer_message(bench, 0, 3)
    bench.flip_row(first + 1, 70, 77)
    bench.ready_mode = "high"
    await bench.wait_until(lambda: bench.stopped_cycles > 4 and bench.sb.taken() > first, 400,
                           "the stop to reach the core")
    assert bench.sb.taken() == first + 1, "rows passed the stop"
    assert int(bench.dut.m_tvalid.value) == 0
    if port_reset_too:
        drops = bench.sb.expected_drops
        await bench.port_reset(2)
        assert bench.sb.expected_drops == drops + 1
        await bench.core_cycles(20)
        assert bench.drops_seen == bench.sb.expected_drops
        assert bench.state_bit(STATE_STOP), "the port reset cleared the stop"
        await bench.core_cycles(20)
    # A syndrome register upset while stopped leaves the stop in place
    bench.flip(bench.dut.u_port.syndrome_held, ((first + 1) % 2) * SYNDROME_BITS + 9)
    stopped = bench.stopped_cycles
    await bench.core_cycles(20)
    assert bench.stopped_cycles == stopped + 20, "core_stopped did not stay high"
    closing = bench.sb.closing_beats
    await bench.core_reset(3)
    await bench.wait_run()
    await bench.drain()
    assert bench.sb.closing_beats == closing + (0 if port_reset_too else 1)
    assert not bench.state_bit(STATE_STOP)


async def case_stop_then_port_reset(bench):
    await case_double_upset_stop(bench, port_reset_too=True)


async def case_output_copy_upsets(bench):
    # One copy of the output register loses bit 5 of TDATA, then one copy of the valid flag
    # falls and one copy of TUSER rises, while the sink holds tready low
    first = await offer_message(bench, 0, 2)
    dut = bench.dut
    beat = int(dut.m_tdata.value)
    bench.flip(dut.u_port.u_output.copy1_q, 5)
    await bench.port_cycles(2)
    bench.flip(dut.u_port.state_copy, 2 * STATE_BITS + STATE_VALID)
    await Timer(1, unit="ps")
    assert int(dut.m_tvalid.value) == 1 and int(dut.m_tdata.value) == beat
    await bench.port_cycles(2)
    bench.flip(dut.u_port.u_output.copy0_q, OUT_TUSER)
    await Timer(1, unit="ps")
    assert int(dut.m_tuser.value) == 0
    await bench.port_cycles(2)
    bench.ready_mode = "high"
    await bench.wait_until(lambda: bench.sb.taken() >= first + 2, 400, "the message")
    await bench.drain()


async def case_upsets_in_flush(bench):
    # Rows wait in the banks and one is held for the sink when rst_n falls. During the flush a
    # row bit, one copy of bank 0's read pointer and one copy of the stop flag flip.
    first = await offer_message(bench, 1, 6)
    bench.core_reset_left = 3
    await FallingEdge(bench.dut.clk)
    bench.sb.core_reset()
    old_epoch = bench.epoch
    await bench.port_cycles(6)
    dut = bench.dut
    for index in range(first + 2, first + 6):
        try:
            bank, slot = bench.slot_of(index)
        except AssertionError:
            continue
        bench.flip(dut.g_bank[bank].u_fifo.storage[slot], ROW_DATA + 12)
        break
    bench.flip(dut.g_bank[0].u_fifo.read_copy, POINTER_BITS + 1)
    bench.flip(dut.u_port.state_copy, STATE_STOP)
    bench.drops_seen = 0
    bench.new_epoch()
    assert bench.epoch != old_epoch
    await bench.wait_run()
    assert bench.stopped_cycles == 0 or not int(dut.core_stopped.value)
    await bench.port_cycles(6)
    assert int(dut.m_tvalid.value) == 1
    closing = bench.sb.closing_beats
    await bench.drain()
    assert bench.sb.closing_beats == closing + 1


async def case_long_port_reset(bench, second_flip=False):
    # The sink has no message open, the next message's first beat is held, and the port reset
    # lasts ten cycles. One copy of the beat flips in its fifth cycle, and a bit of the next row.
    first = await offer_message(bench, 0, 3)
    dut = bench.dut
    beat = int(dut.m_tdata.value)
    bench.port_reset_left = 10
    await bench.port_cycles(5)
    bench.flip(dut.u_port.u_output.copy2_q, 9)
    bench.flip_row(first + 1, *((130, 131) if second_flip else (130,)))
    await bench.port_cycles(4)
    assert not bench.state_bit(STATE_STOP), "the port stopped during its reset"
    await bench.port_cycles(2)
    await Timer(1, unit="ps")
    assert int(dut.m_tvalid.value) == 1 and int(dut.m_tdata.value) == beat
    bench.ready_mode = "high"
    if second_flip:
        await bench.wait_until(lambda: bench.stopped_cycles > 0, 400, "the stop")
        assert bench.sb.taken() == first + 1
        await bench.core_reset(3)
        await bench.wait_run()
    else:
        await bench.wait_until(lambda: bench.sb.taken() >= first + 3, 400, "the message")
    await bench.drain()


async def case_long_port_reset_stop(bench):
    await case_long_port_reset(bench, second_flip=True)


async def case_port_reset_in_flush_held_last(bench):
    # Row 1 of a 2-row message, with TLAST, is held when rst_n falls, and the port is reset for
    # two cycles before the flush is done. Nothing is offered until then, and the row never is.
    first = await offer_message(bench, 1, 2)
    bench.core_reset_left = 3
    await FallingEdge(bench.dut.clk)
    bench.sb.core_reset()
    bench.drops_seen = 0
    bench.new_epoch()
    await bench.port_cycles(6)
    bench.port_reset_left = 2
    await bench.port_cycles(3)
    await bench.wait_run()
    bench.ready_mode = "high"
    await bench.drain()
    delivered_old = [beat for beat in bench.sb.log if not beat[3] and beat[0] >> TAG_EPOCH ==
                     (bench.epoch - 1) & 0xFF and (beat[0] >> TAG_INDEX) & 0xFFFF == first + 1]
    assert not delivered_old, "the held TLAST beat was taken after the port reset"


async def case_slow_port_banks_full(bench):
    # Rows wait in bank 0 with the core's write pointer three steps ahead when rst_n falls. The
    # port must never move them after the flush.
    bench.ready_mode = "low"
    bench.land_limit = bench.land_index + 7
    await bench.core_cycles(80)
    await bench.core_reset(3)
    await bench.wait_run()
    bench.ready_mode = "high"
    await bench.drain()


async def case_syndrome_and_pointer_upsets(bench):
    # Bits of the waiting row's syndrome register flip in the cycle before its move, into the
    # column of data bit 0, then one copy of a read pointer and of a write pointer
    for flip in ("syndrome", "read_pointer", "write_pointer"):
        first = await offer_message(bench, 0, 3)
        dut = bench.dut
        held = int(dut.u_checker.held_moves.value)
        if flip == "syndrome":
            bank = (first + 1) % 2
            await in_take_cycle(bench)
            bench.flip(dut.u_port.syndrome_held, *[bank * SYNDROME_BITS + bit for bit in range(3)])
            await bench.port_cycles(2)
            assert int(dut.u_checker.held_moves.value) > held, "the move was not held"
        elif flip == "read_pointer":
            bench.flip(dut.g_bank[1].u_fifo.read_copy, 0)
        else:
            bench.flip(dut.g_bank[0].u_fifo.write_copy, 2 * POINTER_BITS + 1)
        await FallingEdge(dut.m_clk)
        bench.ready_mode = "high"
        await bench.wait_until(lambda: bench.sb.taken() >= first + 3, 400, "the message")
    await bench.drain()


async def case_poisoned_row(bench):
    rows = bench.sb.rows[bench.epoch]
    target = bench.land_index + 10
    rows[target].poisoned = True
    bench.land_limit = target + 4
    bench.ready_mode = "high"
    await bench.wait_until(lambda: bench.stopped_cycles > 4, 2000, "the stop")
    assert bench.sb.taken() == target
    await bench.core_reset(3)
    await bench.wait_run()
    await bench.drain()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def port_reset_mid_message(dut):
    await each_clock(dut, SEED + 10, case_port_reset_mid_message, lengths=(1, 8))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def m_axis_port_reset_then_core_reset(dut):
    await each_clock(dut, SEED + 11, case_port_reset_then_core_reset, lengths=(1, 8))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def core_reset_held_beat(dut):
    await each_clock(dut, SEED + 12, case_core_reset_held_beat)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def port_reset_closing_owed(dut):
    await each_clock(dut, SEED + 17, case_port_reset_closing_owed)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def drop_count_then_core_reset(dut):
    await each_clock(dut, SEED + 13, case_drop_count_then_core_reset)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def port_clock_stops(dut):
    await each_clock(dut, SEED + 14, case_clock_stops)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def m_axis_core_reset_then_port_reset_held_last(dut):
    await each_clock(dut, SEED + 15, case_port_reset_in_flush_held_last)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def m_axis_flush_slow_port_banks_full(dut):
    await each_clock(dut, SEED + 16, case_slow_port_banks_full)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def upset_bank_bit(dut):
    await each_clock(dut, SEED + 20, case_single_upset_waiting)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def upset_two_bits_stop(dut):
    await each_clock(dut, SEED + 21, case_double_upset_stop)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def upset_stop_then_port_reset(dut):
    await each_clock(dut, SEED + 22, case_stop_then_port_reset)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def upset_output_copies(dut):
    await each_clock(dut, SEED + 23, case_output_copy_upsets)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def upset_in_flush(dut):
    await each_clock(dut, SEED + 24, case_upsets_in_flush)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def upset_in_long_port_reset(dut):
    await each_clock(dut, SEED + 25, case_long_port_reset)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def upset_stop_after_long_port_reset(dut):
    await each_clock(dut, SEED + 26, case_long_port_reset_stop)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def upset_syndrome_and_pointers(dut):
    await each_clock(dut, SEED + 27, case_syndrome_and_pointer_upsets)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def poisoned_row(dut):
    await each_clock(dut, SEED + 28, case_poisoned_row)


# Power-on: the crossing's reset arrives at the third core edge, as from the reset tree, and the
# output register starts valid and full of ones (m_axis_power_on_valid_set)
async def power_on(dut, period_name, late, seed):
    bench = Bench(dut, seed, PORT_PERIODS_PS[period_name])
    bench.period_name = period_name
    bench.port_clock_on = not late
    dut.rst_n.value = 1
    dut.m_rst_n.value = 0
    dut.m_tready.value = 1
    dut.bank_write.value = 0
    dut.bank_row.value = 0
    dut.clk.value = 0
    dut.m_clk.value = 0
    await Timer(1, unit="ns")
    state = int(dut.u_port.state_copy.value)
    for copy in range(COPIES):
        state |= 1 << (copy * STATE_BITS + STATE_VALID)
    dut.u_port.state_copy.value = state
    for copy in range(COPIES):
        getattr(dut.u_port.u_output, f"copy{copy}_q").value = (1 << OUT_TUSER) - 1
    cocotb.start_soon(bench.core_clock())
    cocotb.start_soon(bench.port_clock())
    bench.port_reset_left = 1 << 30
    cocotb.start_soon(bench.port_side())
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    bench.core_reset_left = 2
    cocotb.start_soon(bench.core_side())
    if late:
        await bench.core_cycles(3)
        await Timer(1, unit="us")
        bench.port_clock_on = True
        await bench.port_cycles(4)
    else:
        # Through the fourth port edge after the reset edge, and four port cycles at least
        await RisingEdge(dut.clk)
        await bench.port_cycles(4)
    bench.port_reset_left = 0
    bench.new_epoch()
    await bench.wait_run()
    bench.land_limit = 120
    await bench.drain()
    assert bench.sb.closing_beats == 0, "closing beat after power-on"
    assert bench.sb.delivered >= 100


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def power_on_late_port_clock_40(dut):
    await power_on(dut, "40", True, SEED + 30)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def power_on_late_port_clock_160(dut):
    await power_on(dut, "160", True, SEED + 31)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def power_on_port_clock_with_core_160(dut):
    await power_on(dut, "160", False, SEED + 32)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def power_on_port_clock_with_core_80(dut):
    await power_on(dut, "80", False, SEED + 33)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def power_on_port_clock_with_core_40(dut):
    await power_on(dut, "40", False, SEED + 34)


RTL = ["ports/um_egress.f"]
CHECKERS = [
    "dv/checkers/um_reset_seen.sv",
    "dv/checkers/um_port_flush_checker.sv",
    "dv/checkers/um_egress_crossing_checker.sv",
]
FIFO_CHECKER = ["dv/checkers/um_async_fifo_checker.sv"]
DEFINES = {"UM_SYNC_RANDOM_DELAY": 1}
CLEAN_CASES = [
    "traffic_40",
    "traffic_80",
    "traffic_160",
    "port_reset_mid_message",
    "m_axis_port_reset_then_core_reset",
    "core_reset_held_beat",
    "port_reset_closing_owed",
    "drop_count_then_core_reset",
    "port_clock_stops",
    "m_axis_core_reset_then_port_reset_held_last",
    "m_axis_flush_slow_port_banks_full",
    "power_on_late_port_clock_40",
    "power_on_late_port_clock_160",
    "power_on_port_clock_with_core_160",
    "power_on_port_clock_with_core_80",
    "power_on_port_clock_with_core_40",
]
UPSET_CASES = [
    "traffic_upsets_40",
    "traffic_upsets_80",
    "traffic_upsets_160",
    "upset_bank_bit",
    "upset_two_bits_stop",
    "upset_stop_then_port_reset",
    "upset_output_copies",
    "upset_in_flush",
    "upset_in_long_port_reset",
    "upset_stop_after_long_port_reset",
    "upset_syndrome_and_pointers",
    "poisoned_row",
]


@pytest.mark.parametrize("testcase", CLEAN_CASES)
def test_egress_crossing(testcase):
    run(name="egress_crossing", toplevel="um_egress_crossing", filelists=RTL,
        sources=CHECKERS + FIFO_CHECKER, defines=DEFINES, testcase=testcase, shared=True)


# The crossing FIFO's checker compares every read with the entry as written, so the runs that
# flip stored bits leave it out
@pytest.mark.parametrize("testcase", UPSET_CASES)
def test_egress_crossing_upsets(testcase):
    run(name="egress_crossing_upsets", toplevel="um_egress_crossing", filelists=RTL,
        sources=CHECKERS, defines=DEFINES, testcase=testcase, shared=True,
        plusargs=["+um_egress_crossing_upsets"])
