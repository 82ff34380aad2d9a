"""Message unpacker and credit manager against the framing model: streams, errors, credits,
session end, reset and throughput."""

import fcntl
import os
import random
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import unpacker_model as um
from cocotb_run import build_root, run

SEED = 4099
WATCHDOG_US = 2000
GRANT_DELAY = 136
ROWS_PER_UNIT = 8
FULL_KEEP = (1 << 32) - 1
# receive_discarded is the top field of um_events_t
DISCARDED_BITS = 3
# The walker's flit tag is the top field of its walk state
FLIT_TAG_BITS = 2


class Bench:
    """Drives the release port, takes the four outputs and returns credit to the transmitter."""

    def __init__(self, dut, seed, pause_chance=0.0, switch_chance=0.0, check_credit=True):
        self.dut = dut
        self.rng = random.Random(seed)
        self.transmitter = um.Transmitter(
            random.Random(seed + 1), pause_chance, switch_chance, check_credit
        )
        self.decoder = um.Decoder()
        self.beats = deque()
        self.current = None
        self.valid_chance = 1.0
        self.ready_chance = [1.0] * um.CLASSES
        self.stall_until = [0] * um.CLASSES
        self.received = [[] for _ in range(um.CLASSES)]
        self.partial = [[] for _ in range(um.CLASSES)]
        self.cycle = 0
        self.release_stalls = 0
        self.beats_taken = 0
        self.rows_out = 0
        self.grant_log = deque()
        self.seen_grant = [0] * um.CLASSES
        self.credit_feedback = check_credit
        self.auto_refill = True
        self.max_fatal_seen = 0
        # Record count and directory of every flit queued
        self.directories = []
        # The hold buffer releases payload flits in order, numbered from 0 in each session
        self.release_seq = 0

    async def start(self, clock=True):
        dut = self.dut
        # reset low by the first rising edge
        dut.rst_n.value = 0
        if clock:
            Clock(dut.clk, 10, unit="ns").start()
        dut.release_valid.value = 0
        dut.release_data.value = 0
        dut.release_first.value = 0
        dut.release_last.value = 0
        dut.release_record_count.value = 0
        dut.release_directory.value = 0
        dut.m_tready.value = 0
        dut.row_consume.value = 0
        dut.rx_lc_valid.value = 0
        dut.rx_lc_link_ctrl.value = 0
        dut.session_end.value = 0
        dut.other_fatal.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        # Outputs settle on the new reset value before the first step reads them
        await Timer(1, unit="ns")

    # Traffic
    def number(self, flit):
        """The flit under the next number that the hold buffer would release."""
        numbered = um.renumber(flit, self.release_seq)
        self.release_seq = (self.release_seq + 1) % um.SEQ_MODULO
        return numbered

    def queue_flit(self, flit):
        flit = self.number(flit)
        self.decoder.decode(flit)
        beats, count, directory = um.flit_beats(flit)
        self.directories.append((count, directory))
        for index, beat in enumerate(beats):
            sideband = (count, directory) if index == 0 else (0, 0)
            self.beats.append((beat, index == 0, index == um.BEATS - 1) + sideband)

    def refill(self):
        while len(self.beats) < 2 * um.BEATS:
            flit = self.transmitter.next_flit()
            if flit is None:
                return
            self.queue_flit(flit)

    def queue_messages(self, msg_class, sizes, abort_chance=0.0):
        for size in sizes:
            dwords = um.random_message(self.rng, size)
            abort_after = None
            if abort_chance and self.rng.random() < abort_chance:
                abort_after = self.rng.randint(1, size)
            self.transmitter.queue(msg_class, dwords, abort_after)

    def grant_feedback(self):
        value = int(self.dut.grant_counter.value)
        self.grant_log.append((self.cycle, value))
        while self.grant_log and self.grant_log[0][0] <= self.cycle - GRANT_DELAY:
            _, counters = self.grant_log.popleft()
            for msg_class in range(um.CLASSES):
                counter = (counters >> (5 * msg_class)) & 31
                units = (counter - self.seen_grant[msg_class]) % 32
                self.seen_grant[msg_class] = counter
                self.transmitter.grant(msg_class, units * ROWS_PER_UNIT)

    async def step(self):
        dut = self.dut
        ready = int(dut.release_ready.value)
        tvalid = int(dut.m_tvalid.value)

        # Outputs
        tready = 0
        for msg_class in range(um.CLASSES):
            if self.cycle >= self.stall_until[msg_class] and (
                self.ready_chance[msg_class] >= 1.0 or self.rng.random() < self.ready_chance[msg_class]
            ):
                tready |= 1 << msg_class
        dut.m_tready.value = tready
        taken = tvalid & tready
        if taken:
            self.take_outputs(taken)

        # Release port
        if self.current is None:
            if self.auto_refill and len(self.beats) < um.BEATS:
                self.refill()
            if self.beats and (self.valid_chance >= 1.0 or self.rng.random() < self.valid_chance):
                self.current = self.beats.popleft()
        if self.current is not None:
            beat, first, last, count, directory = self.current
            dut.release_valid.value = 1
            dut.release_data.value = beat
            dut.release_first.value = int(first)
            dut.release_last.value = int(last)
            # The sideband goes with beat 0, whatever its mark says
            dut.release_record_count.value = count
            dut.release_directory.value = directory
            if ready:
                self.current = None
                self.beats_taken += 1
            else:
                self.release_stalls += 1
        else:
            dut.release_valid.value = 0

        if self.credit_feedback and self.cycle % 4 == 0:
            self.grant_feedback()
        self.cycle += 1
        await FallingEdge(dut.clk)

    def take_outputs(self, taken):
        data = int(self.dut.m_tdata.value)
        keep = int(self.dut.m_tkeep.value)
        last = int(self.dut.m_tlast.value)
        for msg_class in range(um.CLASSES):
            if not (taken >> msg_class) & 1:
                continue
            self.rows_out += 1
            beat = (data >> (256 * msg_class)) & ((1 << 256) - 1)
            beat_keep = (keep >> (32 * msg_class)) & FULL_KEEP
            beat_last = (last >> msg_class) & 1
            if beat_last:
                dwords = 0
                while dwords < 8 and (beat_keep >> (4 * dwords)) & 0xF == 0xF:
                    dwords += 1
                assert dwords >= 1 and beat_keep == (1 << (4 * dwords)) - 1, (
                    f"class {msg_class} last TKEEP {beat_keep:#x}"
                )
            else:
                assert beat_keep == FULL_KEEP, f"class {msg_class} middle TKEEP {beat_keep:#x}"
                dwords = 8
            message = self.partial[msg_class]
            message += [(beat >> (32 * d)) & 0xFFFFFFFF for d in range(dwords)]
            assert len(message) <= um.MAX_DWORDS, f"class {msg_class} message too long"
            if beat_last:
                self.received[msg_class].append(list(message))
                message.clear()
                self.check_prefix(msg_class)

    def check_prefix(self, msg_class):
        count = len(self.received[msg_class])
        expected = self.decoder.delivered[msg_class]
        assert count <= len(expected), f"class {msg_class}: message {count} was never sent"
        assert self.received[msg_class][-1] == expected[count - 1], (
            f"class {msg_class}: message {count - 1} differs"
        )

    async def run(self, cycles, until=None):
        for _ in range(cycles):
            await self.step()
            if until is not None and until():
                return True
        return False

    async def drain(self, limit=20000):
        """Run until every queued beat is taken and every expected message has come out."""

        def done():
            return (
                not self.beats
                and self.current is None
                and all(
                    len(self.received[c]) == len(self.decoder.delivered[c]) for c in range(um.CLASSES)
                )
            )

        saved = self.auto_refill
        reached = await self.run(limit, until=lambda: done() and self.transmitter.idle())
        self.auto_refill = saved
        assert reached, "traffic did not drain: " + self.summary()

    def summary(self):
        return "received %s expected %s" % (
            [len(r) for r in self.received],
            [len(d) for d in self.decoder.delivered],
        )

    def check_streams(self):
        for msg_class in range(um.CLASSES):
            assert self.received[msg_class] == self.decoder.delivered[msg_class], (
                f"class {msg_class} stream: " + self.summary()
            )
            assert not self.partial[msg_class], f"class {msg_class} left a partial message"

    @property
    def fatal(self):
        return int(self.dut.fatal.value)

    async def session_end(self):
        """End the session at both ends: the far transmitter restarts with no credit."""
        assert not self.beats and self.current is None, "flits left across the session end"
        self.release_seq = 0
        self.dut.session_end.value = 1
        await self.step()
        self.dut.session_end.value = 0
        # Every unit clears its fatal cause at the session end
        self.dut.other_fatal.value = 0
        self.decoder.session_end()
        transmitter = self.transmitter
        transmitter.current = [None] * um.CLASSES
        transmitter.open_segment = None
        transmitter.credit_rows = [0] * um.CLASSES
        # Counters seen before the restart must not count as grants
        feedback = self.credit_feedback
        self.credit_feedback = False
        await self.run(10)
        self.seen_grant = [0] * um.CLASSES
        self.grant_log.clear()
        self.credit_feedback = feedback

    def grant_counters(self):
        value = int(self.dut.grant_counter.value)
        return [(value >> (5 * c)) & 31 for c in range(um.CLASSES)]


class DiscardWatch:
    """Every cycle in which the unpacker's events output carries discarded flits, as (cycle,
    amount, stopped). The output is registered, so stopped is the flag of the cycle before, in
    which the flits were counted."""

    def __init__(self, dut):
        self.dut = dut
        self.counted = []
        self.first_stopped = None
        cocotb.start_soon(self.watch())

    async def watch(self):
        unpacker = self.dut.u_unpacker
        cycle = 0
        stopped_before = 0
        while True:
            await FallingEdge(self.dut.clk)
            await Timer(1, unit="ns")
            cycle += 1
            events = unpacker.events.value
            amount = events.to_unsigned() >> (len(events) - DISCARDED_BITS)
            stopped = int(unpacker.stopped.value)
            if stopped and self.first_stopped is None:
                self.first_stopped = cycle
            if amount:
                self.counted.append((cycle, amount, stopped_before))
            stopped_before = stopped

    @property
    def total(self):
        return sum(amount for _, amount, _ in self.counted)


def sizes_for(rng, count, low=2, high=128):
    return [rng.randint(low, high) for _ in range(count)]


# Streams


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_traffic(dut):
    """Sizes 8-512 bytes, four classes, pauses, start switches, aborts, gaps and backpressure."""
    bench = Bench(dut, SEED, pause_chance=0.08, switch_chance=0.15)
    await bench.start()
    for msg_class in range(um.CLASSES):
        bench.queue_messages(msg_class, sizes_for(bench.rng, 60), abort_chance=0.05)
    bench.valid_chance = 0.85
    bench.ready_chance = [0.9, 0.6, 0.3, 1.0]
    await bench.drain(40000)
    bench.check_streams()
    assert bench.fatal == 0, f"fatal {bench.fatal:#x}"
    assert sum(len(r) for r in bench.received) > 200


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def short_messages(dut):
    """8 to 24-byte messages fill the directory: many pieces per window, pads and aborts."""
    bench = Bench(dut, SEED + 5, pause_chance=0.1, switch_chance=0.2)
    await bench.start()
    for msg_class in range(um.CLASSES):
        bench.queue_messages(msg_class, sizes_for(bench.rng, 120, 2, 6), abort_chance=0.05)
    bench.valid_chance = 0.9
    bench.ready_chance = [1.0, 0.3, 0.6, 1.0]
    await bench.drain(40000)
    bench.check_streams()
    assert bench.fatal == 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def full_directory(dut):
    """15 records (data area of 55 dwords), a flit with no records and ignored class fields."""
    bench = Bench(dut, SEED + 6)
    await bench.start()
    bench.auto_refill = False
    rec = um.record
    rng = bench.rng
    # start(0), 14 positions of 3-dword messages round robin, class 1 left open at dword 42
    records = [rec(0, um.START)] + [rec((k + 1) % 4, 3 * k + 2) for k in range(14)]
    bench.queue_flit(um.build_flit(records, um.random_message(rng, 55)))
    # no records: class 1 goes on over all 59 dwords
    bench.queue_flit(um.build_flit([], um.random_message(rng, 59)))
    # class 1 ends, then class 3 ends on the last dword, whose class field is ignored
    bench.queue_flit(um.build_flit([rec(3, 40), rec(1, 57)], um.random_message(rng, 58)))
    # class 2 pauses, class 3 sends, class 2 resumes and ends, then a pad
    bench.queue_flit(
        um.build_flit(
            [rec(2, um.START), rec(0, um.PAUSE), rec(3, 9), rec(2, 19), rec(1, 50), rec(0, um.PAD)],
            um.random_message(rng, 57),
        )
    )
    bench.queue_flit(um.build_flit([rec(2, um.START), rec(0, 4), rec(0, 56), rec(0, um.PAD)],
                                   um.random_message(rng, 57)))
    assert bench.decoder.fatal == 0
    await bench.run(300)
    bench.check_streams()
    assert [len(d) for d in bench.decoder.delivered] == [5, 4, 6, 5], bench.summary()
    assert bench.fatal == 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def long_stalls(dut):
    """Long output stalls: the stalled class stops on credit, the others keep flowing."""
    bench = Bench(dut, SEED + 10)
    await bench.start()
    for msg_class in range(um.CLASSES):
        bench.queue_messages(msg_class, sizes_for(bench.rng, 50, 16, 128))
    bench.ready_chance = [1.0, 0.5, 1.0, 0.7]
    bench.stall_until = [0, 0, 3000, 0]
    await bench.run(2500)
    # Class 2 holds at most its 128 rows and the others go on
    assert len(bench.received[2]) == 0
    assert len(bench.received[0]) > 20, bench.summary()
    bench.stall_until = [0, 3500, 0, 0]
    await bench.run(1500)
    await bench.drain(30000)
    bench.check_streams()
    assert bench.fatal == 0


# Credits


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def credit_grants(dut):
    """16 units at start, none while nothing is read, one per 8 rows read."""
    bench = Bench(dut, SEED + 20, check_credit=False)
    bench.credit_feedback = False
    await bench.start()
    await bench.run(4)
    assert bench.grant_counters() == [16] * 4, bench.grant_counters()
    bench.stall_until = [10**9] * 4
    rows = [0] * 4
    for msg_class in range(um.CLASSES):
        sizes = sizes_for(bench.rng, 6, 2, 40)
        rows[msg_class] = sum(-(-size // 8) for size in sizes)
        bench.queue_messages(msg_class, sizes)
    bench.transmitter.credit_rows = [128] * 4
    await bench.run(600)
    assert bench.grant_counters() == [16] * 4, "granted while nothing was read"
    bench.stall_until = [0] * 4
    await bench.drain()
    await bench.run(20)
    expected = [(16 + rows[c] // 8) % 32 for c in range(um.CLASSES)]
    assert bench.grant_counters() == expected, (bench.grant_counters(), expected)
    bench.check_streams()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def row_beyond_credit(dut):
    """A row beyond the 128 granted rows is fatal and its message is not delivered."""
    bench = Bench(dut, SEED + 30, check_credit=False)
    bench.credit_feedback = False
    await bench.start()
    bench.decoder.rows_allowed = [128] * 4
    bench.stall_until = [10**9] * 4
    bench.queue_messages(1, [40] * 40)
    bench.queue_messages(3, [20] * 4)
    await bench.run(1200)
    assert bench.fatal == um.BEYOND_CREDIT, f"fatal {bench.fatal:#x}"
    assert bench.decoder.fatal == um.BEYOND_CREDIT
    bench.stall_until = [0] * 4
    bench.auto_refill = False
    bench.beats.clear()
    bench.current = None
    await bench.run(1500)
    bench.check_streams()
    assert len(bench.received[1]) == 25, bench.summary()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def transmit_credit(dut):
    """Counter steps add rows, consumes take them, a step above 16 units is fatal."""
    bench = Bench(dut, SEED + 40)
    await bench.start()
    rng = bench.rng
    counters = [0] * 4
    available = [0] * 4
    for step_number in range(400):
        lc_valid = rng.random() < 0.3
        consume = 0
        for c in range(um.CLASSES):
            if available[c] > 0 and rng.random() < 0.4:
                consume |= 1 << c
        if lc_valid:
            for c in range(um.CLASSES):
                room = (128 - available[c] + ((consume >> c) & 1)) // 8
                counters[c] = (counters[c] + rng.randint(0, min(room, 16))) % 32
        link_ctrl = sum(counters[c] << (12 + 5 * c) for c in range(um.CLASSES)) | 1
        dut.rx_lc_valid.value = int(lc_valid)
        dut.rx_lc_link_ctrl.value = link_ctrl
        dut.row_consume.value = consume
        for c in range(um.CLASSES):
            available[c] -= (consume >> c) & 1
        if lc_valid:
            seen = bench.last_counters if hasattr(bench, "last_counters") else [0] * 4
            for c in range(um.CLASSES):
                available[c] += ((counters[c] - seen[c]) % 32) * 8
            bench.last_counters = list(counters)
        await bench.step()
        value = int(dut.rows_available.value)
        observed = [(value >> (8 * c)) & 0xFF for c in range(um.CLASSES)]
        assert observed == available, (step_number, observed, available)
    assert bench.fatal == 0
    dut.row_consume.value = 0
    # A step of 17 units
    counters[2] = (counters[2] + 17) % 32
    dut.rx_lc_valid.value = 1
    dut.rx_lc_link_ctrl.value = sum(counters[c] << (12 + 5 * c) for c in range(um.CLASSES)) | 1
    await bench.step()
    dut.rx_lc_valid.value = 0
    await bench.step()
    assert bench.fatal == um.CREDIT_OVERFLOW, f"fatal {bench.fatal:#x}"
    await bench.run(5)
    assert bench.fatal == um.CREDIT_OVERFLOW, "fatal cause not held"
    await bench.session_end()
    await bench.run(3)
    assert bench.fatal == 0
    assert int(dut.rows_available.value) == 0


# Fatal errors


def fatal_case(name):
    """Flits that end with the error, with good messages before it on several classes."""
    rng = random.Random(SEED + sum(map(ord, name)))
    good = lambda count: um.random_message(rng, count)  # noqa: E731
    rec = um.record
    flits = []
    # A first flit that delivers two messages and leaves class 2 open
    flits.append(
        um.build_flit(
            [rec(0, um.START), rec(1, 9), rec(2, 29)],
            good(57),
        )
    )
    if name == "bad_length_short":
        # class 2 ends, then class 3 sends a one-dword message
        flits.append(um.build_flit([rec(3, 4), rec(0, 5), rec(0, 57)], good(58)))
    elif name == "bad_length_long":
        # class 2 has 28 dwords, two flits without records add 118 more
        flits.append(um.build_flit([], good(59)))
        flits.append(um.build_flit([], good(59)))
        flits.append(um.build_flit([rec(0, 3), rec(0, 57)], good(58)))
    elif name == "reserved_code":
        flits.append(um.build_flit([rec(1, 10), rec(0, um.RESERVED), rec(2, 57)], good(58)))
    elif name == "position_order":
        flits.append(um.build_flit([rec(1, 20), rec(0, 20), rec(2, 57)], good(58)))
    elif name == "position_beyond":
        flits.append(um.build_flit([rec(1, 20), rec(0, 58)], good(58)))
    elif name == "pause_alone":
        flits.append(um.build_flit([rec(1, 20), rec(0, um.PAUSE), rec(2, um.PAD)], good(58)))
    elif name == "pad_not_last":
        flits.append(um.build_flit([rec(1, 20), rec(0, um.PAD), rec(2, 40)], good(58)))
    elif name == "no_open_message":
        # class 2 ends on the last dword, and the next flit has no start record
        flits.append(um.build_flit([rec(0, 57)], good(58)))
        flits.append(um.build_flit([rec(1, 30)], good(58)))
    elif name == "start_not_first":
        flits.append(um.build_flit([rec(1, 20), rec(3, um.START), rec(2, 57)], good(58)))
    else:
        raise ValueError(name)
    return flits


FATAL_CASES = {
    "bad_length_short": um.BAD_LENGTH,
    "bad_length_long": um.BAD_LENGTH,
    "reserved_code": um.MALFORMED,
    "position_order": um.MALFORMED,
    "position_beyond": um.MALFORMED,
    "pause_alone": um.MALFORMED,
    "pad_not_last": um.MALFORMED,
    "no_open_message": um.NO_MESSAGE,
    "start_not_first": um.MALFORMED,
}


async def run_fatal_case(dut, name):
    bench = Bench(dut, SEED + 50)
    await bench.start()
    bench.auto_refill = False
    bench.ready_chance = [0.5] * 4
    for flit in fatal_case(name):
        bench.queue_flit(flit)
    # Traffic after the error is dropped
    bench.queue_flit(um.build_flit([um.record(0, um.START), um.record(1, 7)], [5] * 57))
    assert bench.decoder.fatal == FATAL_CASES[name], "model disagrees with the case"
    await bench.run(400)
    assert bench.fatal == FATAL_CASES[name], f"fatal {bench.fatal:#x}"
    bench.check_streams()
    assert sum(len(r) for r in bench.received) >= 2
    # The session restarts cleanly and carries new traffic
    await bench.session_end()
    await bench.run(5)
    assert bench.fatal == 0
    bench.auto_refill = True
    for msg_class in range(um.CLASSES):
        bench.queue_messages(msg_class, sizes_for(bench.rng, 5))
    await bench.drain()
    bench.check_streams()
    assert bench.fatal == 0


def make_fatal_test(name):
    async def fatal_test(dut):
        await run_fatal_case(dut, name)

    fatal_test.__name__ = f"fatal_{name}"
    fatal_test.__qualname__ = fatal_test.__name__
    return cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")(fatal_test)


for _case in FATAL_CASES:
    globals()[f"fatal_{_case}"] = make_fatal_test(_case)


# Session end and reset


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def session_end_under_traffic(dut):
    """Complete messages are delivered, open ones dropped, and credit restarts at 16 units."""
    bench = Bench(dut, SEED + 60, pause_chance=0.05)
    await bench.start()
    for msg_class in range(um.CLASSES):
        bench.queue_messages(msg_class, sizes_for(bench.rng, 40))
    bench.ready_chance = [0.7, 1.0, 0.4, 0.9]
    for round_number in range(3):
        await bench.run(700)
        # Stop at a flit boundary with open messages, end the session right after the last beat
        bench.auto_refill = False
        await bench.run(40, until=lambda: not bench.beats and bench.current is None)
        # A last flit whose message ends in its last beat, right before the session end
        idle_classes = [c for c in range(um.CLASSES) if bench.decoder.open[c] is None]
        if idle_classes:
            msg_class = idle_classes[0]
            records = [um.record(msg_class, um.START), um.record(msg_class, 56)]
            bench.queue_flit(um.build_flit(records, um.random_message(bench.rng, 58)))
            await bench.run(40, until=lambda: not bench.beats and bench.current is None)
        open_before = sum(m is not None for m in bench.decoder.open)
        await bench.session_end()
        await bench.run(2000, until=lambda: all(
            len(bench.received[c]) == len(bench.decoder.delivered[c]) for c in range(um.CLASSES)))
        await bench.run(40)
        bench.check_streams()
        assert bench.grant_counters() == [16] * 4, (round_number, bench.grant_counters())
        assert round_number > 0 or open_before > 0
        bench.auto_refill = True
    await bench.drain()
    bench.check_streams()
    assert bench.fatal == 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_under_traffic(dut):
    """Reset in mid-traffic, then a beat in the first cycle after reset is taken."""
    bench = Bench(dut, SEED + 70, pause_chance=0.05)
    await bench.start()
    for msg_class in range(um.CLASSES):
        bench.queue_messages(msg_class, sizes_for(bench.rng, 30))
    bench.ready_chance = [0.8] * 4
    for round_number in range(3):
        await bench.run(500 + 137 * round_number)
        dut.rst_n.value = 0
        await bench.run(3)
        # Fresh transmitter, decoder and scoreboard for the new session
        bench.beats.clear()
        bench.current = None
        bench.release_seq = 0
        bench.transmitter = um.Transmitter(random.Random(SEED + round_number), 0.05, 0.1)
        bench.decoder = um.Decoder()
        bench.received = [[] for _ in range(um.CLASSES)]
        bench.partial = [[] for _ in range(um.CLASSES)]
        bench.seen_grant = [0] * um.CLASSES
        bench.grant_log.clear()
        assert int(dut.m_tvalid.value) == 0 and int(dut.release_ready.value) == 0
        bench.transmitter.credit_rows = [128] * 4
        for msg_class in range(um.CLASSES):
            bench.queue_messages(msg_class, sizes_for(bench.rng, 10 + 10 * round_number))
        bench.refill()
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        taken_before = bench.beats_taken
        await bench.step()
        assert bench.beats_taken == taken_before + 1, "beat in the first cycle after reset not taken"
    await bench.drain()
    bench.check_streams()
    assert bench.fatal == 0


# A flit that stops without its last beats


async def run_lost_tail(dut, seed, other_fatal):
    """The release stops after beat 3 of a flit, as after a lost beat in the hold buffer. With
    other_fatal, another unit's cause is raised and held until the session end. A new session
    follows, and nothing from it may be taken as the rest of the old flit."""
    bench = Bench(dut, seed, pause_chance=0.05, switch_chance=0.1)
    await bench.start()
    watch = DiscardWatch(dut)
    discarded = watch.counted
    rng = bench.rng
    for msg_class in range(um.CLASSES):
        bench.queue_messages(msg_class, sizes_for(rng, 12))
    bench.ready_chance = [0.8, 1.0, 0.6, 0.9]
    await bench.run(300)
    bench.auto_refill = False
    await bench.run(40, until=lambda: not bench.beats and bench.current is None)

    # The cut flit: a 6-dword message ends in beat 0, the next one would end in beat 6. The flit
    # never gets its verdict, so the first message is not delivered either.
    idle_classes = [c for c in range(um.CLASSES) if bench.decoder.open[c] is None]
    assert idle_classes and len(idle_classes) < um.CLASSES, "seed gives no class to cut"
    cut_class = idle_classes[0]
    open_before = [m is not None for m in bench.decoder.open]
    records = [um.record(cut_class, um.START), um.record(cut_class, 5), um.record(cut_class, 50)]
    flit = bench.number(um.build_flit(records, um.random_message(rng, 58)))
    delivered_before = [len(d) for d in bench.decoder.delivered]
    beats, count, directory = um.flit_beats(flit)
    kept = 4
    bench.decoder.decode(flit, beats=kept)
    for index in range(kept):
        bench.beats.append((beats[index], index == 0, False, count, directory))
    await bench.run(40, until=lambda: not bench.beats and bench.current is None)
    await bench.run(30)
    assert len(bench.decoder.delivered[cut_class]) == delivered_before[cut_class]
    assert not discarded, f"flits counted before the cut flit was dropped: {discarded}"

    if other_fatal:
        dut.other_fatal.value = um.RECEIVE_STATE
        bench.decoder.stop()
        await bench.run(200)
        # The cause is another unit's, so the unpacker adds none of its own
        assert bench.fatal == 0, f"fatal {bench.fatal:#x}"
        assert int(dut.release_ready.value) == 1, "release port not open while stopped"
    else:
        await bench.run(200)
    bench.check_streams()
    delivered_old = [len(d) for d in bench.decoder.delivered]

    # A new session with new flits
    await bench.session_end()
    await bench.run(5)
    assert bench.fatal == 0
    assert bench.grant_counters() == [16] * 4, bench.grant_counters()
    bench.auto_refill = True
    for msg_class in range(um.CLASSES):
        bench.queue_messages(msg_class, sizes_for(rng, 8))
    await bench.drain()
    bench.check_streams()
    assert bench.fatal == 0, f"fatal {bench.fatal:#x}"
    # The messages left open at the cut were dropped, and the new session delivers on every class
    assert sum(open_before) > 0
    new_messages = [len(bench.received[c]) - delivered_old[c] for c in range(um.CLASSES)]
    assert min(new_messages) >= 8, new_messages

    # The cut flit counts once, at the stop or else at the session restart
    dut._log.info("discarded flits counted (cycle, amount, stopped): %s", discarded)
    assert [(amount, stopped) for _, amount, stopped in discarded] == [(1, int(other_fatal))], discarded


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def lost_tail_fatal_restart(dut):
    """A flit stops after beat 3, another unit raises a fatal cause, then a new session."""
    await run_lost_tail(dut, SEED + 80, other_fatal=True)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def lost_tail_session_end(dut):
    """A flit stops after beat 3 and the session ends with no fatal cause."""
    await run_lost_tail(dut, SEED + 81, other_fatal=False)


# A receive-side stop in the cycle after a flit passes


class MarkedBench(Bench):
    """Keeps, for each flit queued in the session, the messages per class that the model delivers
    before it, and counts the release check's passes."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.marks = []
        self.passed = 0
        self.check = dut.u_unpacker.u_release_check
        self.walker = dut.u_unpacker.u_walker

    def queue_flit(self, flit):
        self.marks.append([len(d) for d in self.decoder.delivered])
        super().queue_flit(flit)

    async def step(self):
        await super().step()
        self.passed += int(self.check.verdict_pass.value)

    def walk_flit(self):
        """Tag of the flit that the walker walks or waits for."""
        walk = self.walker.walk.value
        return walk.to_unsigned() >> (len(walk) - FLIT_TAG_BITS)

    def oldest_flit(self):
        """Tag of the oldest flit that the walker has not finished."""
        if int(self.walker.out_valid.value):
            return int(self.walker.out_flit_tag.value)
        return self.walk_flit()


async def run_stop_after_pass(dut, seed, size, classes, valid_chance, walker_behind):
    """Traffic of `size`-dword messages on `classes`. In the cycle in which a flit passes
    its release check, another unit raises RECEIVE_STATE, so the unpacker stops in the next cycle
    with the walker still on that flit or done with it, as `walker_behind` asks. Every message
    that ends in a released flit must be delivered or lie in a flit that the discarded count
    covers, and the count starts at the passed flit exactly when the walker still holds it."""
    bench = MarkedBench(dut, seed)
    await bench.start()
    watch = DiscardWatch(dut)
    for msg_class in classes:
        bench.queue_messages(msg_class, [size] * 600)
    bench.valid_chance = valid_chance
    await bench.run(300)

    # The passed flit, with the walker inside it or through it. The stop comes a cycle later,
    # when the walker may have moved by one beat.
    for _ in range(2000):
        await bench.step()
        if not int(bench.check.verdict_pass.value):
            continue
        judged = int(bench.check.judge_tag.value)
        if walker_behind:
            chosen = bench.walk_flit() == judged and int(bench.walker.beat_index.value) < um.BEATS - 1
        else:
            chosen = bench.walk_flit() != judged
        if chosen:
            break
    else:
        raise AssertionError("setup: no verdict with the walker where the case needs it")
    passed_flit = bench.passed - 1
    dut.other_fatal.value = um.RECEIVE_STATE
    bench.auto_refill = False
    await bench.step()
    assert int(dut.u_unpacker.stopped.value), "setup: not stopped in the cycle after the verdict"
    holds = bench.oldest_flit() == judged
    dut._log.info("flit %d passed, first stopped cycle with %d beats waiting for the walker and "
                  "the walker %s", passed_flit, int(bench.walker.beat_count.value),
                  "still on it" if holds else "done with it")
    assert holds == walker_behind, "setup: the walker is not where the case needs it"

    # Flits already queued are still released and dropped
    reached = await bench.run(200, until=lambda: not bench.beats and bench.current is None)
    assert reached, "release port stuck while stopped"
    await bench.run(400)
    assert bench.fatal == 0, f"fatal {bench.fatal:#x}"
    assert bench.beats_taken % um.BEATS == 0
    released = bench.beats_taken // um.BEATS
    counted = watch.total
    assert 0 < counted <= released - passed_flit, (counted, released, passed_flit)
    counted_from = released - counted
    owed = bench.marks[counted_from]
    got = [len(r) for r in bench.received]
    dut._log.info("%d flits released, %d counted from flit %d, messages delivered %s, ending "
                  "before flit %d %s", released, counted, counted_from, got, counted_from, owed)
    assert all(g >= o for g, o in zip(got, owed)), (
        f"messages ending before flit {counted_from} lost without a count: delivered {got}, owed {owed}"
    )
    assert not any(bench.partial), "partial message left at the outputs"
    # The passed flit counts exactly when the walker still holds it at the stop
    assert counted_from == passed_flit + (0 if walker_behind else 1), (counted_from, passed_flit)

    # The next session starts with every row free and delivers again
    await bench.session_end()
    bench.decoder = um.Decoder()
    bench.received = [[] for _ in range(um.CLASSES)]
    await bench.run(5)
    assert bench.grant_counters() == [16] * 4, bench.grant_counters()
    bench.auto_refill = True
    for msg_class in range(um.CLASSES):
        bench.queue_messages(msg_class, sizes_for(bench.rng, 8))
    await bench.drain()
    bench.check_streams()
    assert bench.fatal == 0, f"fatal {bench.fatal:#x}"
    assert watch.total == counted, "flits of the new session counted"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def stop_after_pass_walker_behind(dut):
    """4-dword messages on class 0 alone, released back to back, keep the walker three beats behind
    the release port, so the flit that has just passed still has beats in the walker at the
    stop."""
    await run_stop_after_pass(dut, SEED + 85, 4, (0,), 1.0, walker_behind=True)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def stop_after_pass_walker_done(dut):
    """16-dword messages on every class with gaps at the release port, which let the walker catch
    up. It has finished the passed flit at the stop, so the count starts at the next one."""
    await run_stop_after_pass(dut, SEED + 86, 16, tuple(range(um.CLASSES)), 0.5, walker_behind=False)


# Transmit-side causes


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def transmit_cause_waiting_flits(dut):
    """TRANSMIT_STATE and REPLAY_STUCK arrive while flits wait at the release port and class 1's
    output is held. Every message of those flits is delivered, and a receive-side cause raised
    later still stops decoding."""
    bench = Bench(dut, SEED + 90, pause_chance=0.05, switch_chance=0.1)
    await bench.start()
    rng = bench.rng
    for msg_class in range(um.CLASSES):
        bench.queue_messages(msg_class, sizes_for(rng, 30))
    bench.ready_chance = [0.8, 1.0, 0.6, 0.9]
    await bench.run(300)
    bench.stall_until[1] = bench.cycle + 800
    await bench.run(300)
    assert bench.beats or bench.current is not None, "no flit waiting at the release port"
    assert len(bench.decoder.delivered[1]) > len(bench.received[1]), "no class 1 message held"

    # Both transmit-side causes, held as the replay controller holds them
    transmit_causes = um.TRANSMIT_STATE | um.REPLAY_STUCK
    dut.other_fatal.value = transmit_causes
    bench.decoder.block_cause(transmit_causes)
    await bench.run(200)
    assert bench.fatal == 0, f"fatal {bench.fatal:#x}"
    await bench.drain()
    bench.check_streams()

    # A receive-side cause on top of them stops decoding at a flit boundary
    for msg_class in range(um.CLASSES):
        bench.queue_messages(msg_class, sizes_for(rng, 10))
    await bench.run(300)
    bench.auto_refill = False
    await bench.run(40, until=lambda: not bench.beats and bench.current is None)
    await bench.run(30)
    dut.other_fatal.value = transmit_causes | um.RECEIVE_STATE
    bench.decoder.block_cause(um.RECEIVE_STATE)
    bench.auto_refill = True
    await bench.run(400)
    assert int(dut.release_ready.value) == 1, "release port not open while stopped"
    assert bench.fatal == 0, f"fatal {bench.fatal:#x}"
    bench.check_streams()

    # The next session delivers again
    await bench.session_end()
    for msg_class in range(um.CLASSES):
        bench.queue_messages(msg_class, sizes_for(rng, 8))
    await bench.drain()
    bench.check_streams()
    assert bench.fatal == 0, f"fatal {bench.fatal:#x}"


# Throughput

THROUGHPUT_SIZES = [64, 68, 100, 132, 196, 228, 260, 512]
WARMUP = 400
WINDOW = 1600


async def measure(dut, size_bytes, first):
    bench = Bench(dut, SEED + size_bytes)
    await bench.start(clock=first)
    dwords = size_bytes // 4
    for msg_class in range(um.CLASSES):
        bench.queue_messages(msg_class, [dwords] * (2 * (WARMUP + WINDOW) // dwords + 8))
    await bench.run(WARMUP)
    stalls, beats, rows = bench.release_stalls, bench.beats_taken, bench.rows_out
    await bench.run(WINDOW)
    stalls = bench.release_stalls - stalls
    beats = bench.beats_taken - beats
    rows = bench.rows_out - rows
    return stalls, beats / WINDOW, rows / WINDOW


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def throughput(dut):
    """Four saturated classes, outputs always ready: one beat per cycle in, no stall."""
    lines = ["size_bytes release_stalls beats_per_cycle rows_per_cycle"]
    failures = []
    for size in THROUGHPUT_SIZES:
        stalls, beat_rate, row_rate = await measure(dut, size, size == THROUGHPUT_SIZES[0])
        lines.append(f"{size} {stalls} {beat_rate:.3f} {row_rate:.3f}")
        dut._log.info("throughput %d B: stalls %d, %.3f beats/cycle in, %.3f rows/cycle out",
                      size, stalls, beat_rate, row_rate)
        if stalls or beat_rate < 0.99:
            failures.append(size)
    report = Path(os.environ.get("UM_UNPACKER_REPORT", build_root() / "unpacker_throughput.txt"))
    report.parent.mkdir(parents=True, exist_ok=True)
    report.write_text("\n".join(lines) + "\n")
    assert not failures, f"release port stalled at sizes {failures}"


# Consecutive segments of one class

SAME_CLASS_SIZES = [64, 128, 512]


def same_class_boundaries(bench):
    """Position records that end a segment and open the next one in the same class, over the
    flits queued so far, and whether a flit continued class c's open message to dword 7 and
    carried positions 23, 39 and 55 of class c after it, the last message going on into the next
    flit."""
    boundaries = 0
    example_seen = False
    open_class = None
    for count, directory in bench.directories:
        records = [(directory >> (8 * r)) & 0xFF for r in range(count)]
        codes = [value & 63 for value in records]
        last = um.last_data_dword(count)
        current = records[0] >> 6 if codes and codes[0] == um.START else open_class
        classes = [value >> 6 for value in records]
        if codes == [7, 23, 39, 55] and set(classes) == {current}:
            example_seen = True
        for value, code in zip(records, codes):
            if code < last and value >> 6 == current:
                boundaries += 1
            if code <= 58:
                current = value >> 6
        closed = codes and (codes[-1] == um.PAD or codes[-1] == last)
        open_class = None if closed else current
    return boundaries, example_seen


async def measure_same_class(dut, size_bytes, first):
    """Four saturated classes whose transmitter stays on its class at segment boundaries while
    that class has data and credit, every output always ready."""
    bench = Bench(dut, SEED + 200 + size_bytes)
    bench.transmitter.stay = True
    await bench.start(clock=first)
    dwords = size_bytes // 4
    for msg_class in range(um.CLASSES):
        bench.queue_messages(msg_class, [dwords] * ((WARMUP + WINDOW) * 8 // dwords // 3 + 8))
    await bench.run(WARMUP)
    beats = bench.beats_taken
    stalls = bench.release_stalls
    await bench.run(WINDOW)
    beats = bench.beats_taken - beats
    idle = WINDOW - beats - (bench.release_stalls - stalls)
    await bench.drain(30000)
    bench.check_streams()
    assert bench.decoder.delivered == bench.transmitter.sent_messages, "decoder and transmitter differ"
    assert bench.fatal == 0, f"fatal {bench.fatal:#x}"
    return bench, beats / WINDOW, idle


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def same_class_rate(dut):
    """The transmitter stays on its class at segment boundaries, so windows end one message and
    open the next of the same class. Every message arrives, and the release port takes one beat
    per cycle with no stall."""
    failures = []
    for size in SAME_CLASS_SIZES:
        bench, beat_rate, idle = await measure_same_class(dut, size, size == SAME_CLASS_SIZES[0])
        stalls = bench.release_stalls
        boundaries, example_seen = same_class_boundaries(bench)
        dut._log.info(
            "same class %d B: %d release stalls in %d cycles, %.3f beats/cycle and %d cycles "
            "without an offer in the window, %d same-class boundaries, %d messages",
            size, stalls, bench.cycle, beat_rate, idle, boundaries,
            sum(len(r) for r in bench.received))
        assert idle == 0, f"{size} B: the source left {idle} cycles of the window without a beat"
        assert boundaries > 100, f"{size} B: only {boundaries} same-class boundaries"
        if size == 64:
            assert example_seen, "no flit with positions 7, 23, 39 and 55 of one class"
        if stalls or beat_rate < 0.99:
            failures.append(f"{size} B ({stalls} stalls, {beat_rate:.3f} beats/cycle)")
    assert not failures, "release port stalled at " + ", ".join(failures)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def same_class_windows(dut):
    """Windows holding two segments of one class: a pause that its class continues, an end or an
    abort followed by the next message, and a next message that ends in the same window."""
    bench = Bench(dut, SEED + 210)
    await bench.start()
    bench.auto_refill = False
    rec = um.record
    flits = [
        # class 2 pauses at dword 3 and ends at 12, class 1 ends at 30 and opens its next message
        [rec(2, um.START), rec(0, um.PAUSE), rec(2, 3), rec(1, 12), rec(1, 30), rec(0, 56)],
        # class 3 aborts at dword 4 and opens messages at 5, 21 and 23
        [rec(3, um.START), rec(0, um.ABORT), rec(3, 4), rec(3, 20), rec(3, 22), rec(0, 40),
         rec(1, 56)],
        # class 1 ends at 9, and its next message ends at 12 in the same window
        [rec(1, um.START), rec(1, 9), rec(1, 12), rec(2, 30), rec(0, 56)],
        # class 0 pauses at 1, ends at 4 and opens its next message at 5
        [rec(0, um.START), rec(0, um.PAUSE), rec(0, 1), rec(0, 4), rec(0, 56)],
    ]
    for records in flits:
        data = um.random_message(bench.rng, um.last_data_dword(len(records)) + 1)
        bench.queue_flit(um.build_flit(records, data))
    assert bench.decoder.fatal == 0
    await bench.run(300)
    bench.check_streams()
    assert [len(d) for d in bench.decoder.delivered] == [3, 5, 2, 3], bench.summary()
    assert bench.fatal == 0, f"fatal {bench.fatal:#x}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def same_class_random(dut):
    """Sizes 8-512 bytes, pauses, start switches, aborts and backpressure, with the transmitter
    staying on its class at segment boundaries."""
    bench = Bench(dut, SEED + 220, pause_chance=0.08, switch_chance=0.1)
    bench.transmitter.stay = True
    await bench.start()
    for msg_class in range(um.CLASSES):
        bench.queue_messages(msg_class, sizes_for(bench.rng, 60), abort_chance=0.05)
    bench.valid_chance = 0.9
    bench.ready_chance = [1.0, 0.7, 0.4, 1.0]
    await bench.drain(40000)
    bench.check_streams()
    assert bench.fatal == 0, f"fatal {bench.fatal:#x}"
    boundaries, _ = same_class_boundaries(bench)
    assert boundaries > 50, f"only {boundaries} same-class boundaries"


def message_end(bench, number):
    """Flit dword at which the given message ends (counting from 1) in a stream of one class
    without pauses or pads, and the last data dword of its flit."""
    ended = 0
    for count, directory in bench.directories:
        last = um.last_data_dword(count)
        for r in range(count):
            code = (directory >> (8 * r)) & 63
            if code <= last:
                ended += 1
                if ended == number:
                    return code, last
    return None, None


async def run_same_class_credit(dut, size_dwords, first):
    """Class 2 sends a 12-dword message and then messages of `size_dwords` back to back with no
    regard for credit while every output is held. The first 64 messages take the 128 granted
    rows, and the 65th opens in the window where the 64th ends, so its first row is beyond
    credit. That is fatal, and the 64 messages before it are delivered."""
    bench = Bench(dut, SEED + 230 + size_dwords, check_credit=False)
    bench.credit_feedback = False
    bench.transmitter.stay = True
    await bench.start(clock=first)
    bench.decoder.rows_allowed = [128] * 4
    bench.stall_until = [10**9] * 4
    bench.queue_messages(2, [12] + [size_dwords] * 80)
    await bench.run(1500)
    assert bench.decoder.fatal == um.BEYOND_CREDIT, "model disagrees with the case"
    end, last = message_end(bench, 64)
    assert end is not None and end < last and (end + 2) // 8 == (end + 3) // 8, (end, last)
    assert bench.fatal == um.BEYOND_CREDIT, f"fatal {bench.fatal:#x}"
    bench.stall_until = [0] * 4
    bench.auto_refill = False
    bench.beats.clear()
    bench.current = None
    await bench.run(1500)
    bench.check_streams()
    assert len(bench.received[2]) == 64, bench.summary()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def same_class_beyond_credit(dut):
    """The row beyond credit opens a message in the window where the message before it ends,
    once with no row of the ending message in that window and once with its last row there."""
    # 16-dword messages end in the window after their second row starts, 9-dword ones in it
    await run_same_class_credit(dut, 16, True)
    await run_same_class_credit(dut, 9, False)


RTL = [
    "um_pkg.sv",
    "lib/um_vote_reg.sv",
    "lib/um_secded_pkg.sv",
    "unpacker/um_unpack_pkg.sv",
    "sequencer/um_crc64_table_pkg.sv",
    "if/um_release_if.sv",
    "if/um_axis_bank_if.sv",
    "if/um_credit_if.sv",
    "if/um_rx_lc_if.sv",
    "if/um_alarm_if.sv",
    "if/um_link_status_if.sv",
    "lib/um_ram_2p.sv",
    "lib/um_secded_encode.sv",
    "lib/um_secded_decode.sv",
    "lib/um_ram_2p_ecc.sv",
    "unpacker/um_unpack_fifo.sv",
    "unpacker/um_directory_parser.sv",
    "unpacker/um_segment_walker.sv",
    "unpacker/um_unpack_router.sv",
    "unpacker/um_release_check.sv",
    "unpacker/um_output_fifo.sv",
    "unpacker/um_rx_message_buffer.sv",
    "unpacker/um_credit_manager.sv",
    "unpacker/um_msg_unpacker.sv",
]
SOURCES = [
    "dv/checkers/um_reset_seen.sv",
    "dv/checkers/um_msg_unpacker_checker.sv",
    "dv/checkers/um_output_fifo_checker.sv",
    "dv/checkers/um_ram_ecc_checker.sv",
    "dv/tests/unit/unpacker/um_msg_unpacker_tb.sv",
]
TESTCASES = [
    "random_traffic",
    "short_messages",
    "full_directory",
    "long_stalls",
    "credit_grants",
    "row_beyond_credit",
    "transmit_credit",
    "session_end_under_traffic",
    "reset_under_traffic",
    "lost_tail_fatal_restart",
    "lost_tail_session_end",
    "stop_after_pass_walker_behind",
    "stop_after_pass_walker_done",
    "transmit_cause_waiting_flits",
    "throughput",
    "same_class_rate",
    "same_class_windows",
    "same_class_random",
    "same_class_beyond_credit",
] + [f"fatal_{name}" for name in FATAL_CASES]


@pytest.mark.parametrize("testcase", TESTCASES)
def test_unpacker(testcase):
    # Tests share one build, so parallel workers take turns on it
    lock_path = build_root() / "unpacker.lock"
    lock_path.parent.mkdir(parents=True, exist_ok=True)
    with open(lock_path, "w", encoding="utf-8") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        run(
            name="unpacker",
            toplevel="um_msg_unpacker_tb",
            rtl=RTL,
            sources=SOURCES,
            testcase=testcase,
            build_args=["-Wno-fatal"],
        )


if __name__ == "__main__":
    pytest.main([__file__])
