"""Testbench of one egress crossing: a core-side writer of bank rows, a sink and the model."""

import importlib.util
import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from clocks import drive_clock, period_ps

MODEL_DIR = Path(__file__).resolve().parents[3] / "model"
if "model" not in sys.modules:
    spec = importlib.util.spec_from_file_location(
        "model", MODEL_DIR / "__init__.py", submodule_search_locations=[str(MODEL_DIR)])
    module = importlib.util.module_from_spec(spec)
    sys.modules["model"] = module
    spec.loader.exec_module(module)

from model.port_egress import (  # noqa: E402
    BANK_DEPTH,
    BANKS,
    CODED_ROW_BITS,
    DATA_LSB,
    ROW_BITS,
    Beat,
    EgressModel,
    encode_row,
    message_rows,
)

TRACE = os.environ.get("UM_EGRESS_TRACE") == "1"
CORE_MHZ = 80
FREE_BITS = 3
POWER_ON_CORE_CYCLES = 3
# Port edges after the reset edge through which the power-on rule holds the port reset
POWER_ON_PORT_EDGES = 5


class Bench:
    def __init__(self, dut, seed, port_mhz, ppm=0.0, jitter=0.0, core_jitter=0.0,
                 port_phase_ps=3100, port_start_ps=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.seed = seed
        self.port_mhz = port_mhz
        self.ppm = ppm
        self.jitter = jitter
        self.core_jitter = core_jitter
        self.port_phase_ps = port_phase_ps
        self.port_start_ps = port_start_ps
        self.core_ps = round(period_ps(CORE_MHZ))
        self.port_ps = round(period_ps(port_mhz, ppm))
        self.model = EgressModel(self.core_ps, self.port_ps, name=f"m_axis at {port_mhz} MHz")

        # Core side
        self.core_cycle = 0
        self.core_reset_left = POWER_ON_CORE_CYCLES
        # rst_n of the next core cycles, one value a cycle, ahead of core_reset_left
        self.core_reset_pattern = []
        self.source = deque()
        self.corrupt = None
        self.write_share = 1.0
        self.vary_write_share = True
        self.pipeline = deque()
        self.session_row = 0
        self.run = 0
        self.pending = 1
        self.stopped = 0
        self.drop_pulses = 0
        self.reset_edges = []
        self.run_rises = []
        self.rows_written = 0
        self.free_seen = [set() for _ in range(BANKS)]
        self.core_hook = None
        self.in_core_reset = False

        # Port side
        self.port_cycle = 0
        self.port_reset_left = 0
        self.power_on_hold = True
        self.ready_share = 0.8
        self.vary_ready_share = True
        self.ready_force = None
        self.port_hook = None
        self.taken_in_message = 0
        self.offer = None
        self.sampled = None
        self.taken = []
        self.tuser_beats = 0
        self.port_resets = 0
        self.port_low_since = 0
        self.port_high_since = 0

    # Start-up

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.m_rst_n.value = 0
        dut.m_tready.value = 0
        dut.bank_write.value = 0
        dut.bank_row.value = 0
        self.port_low_since = get_sim_time("ps")
        self.tasks = [
            cocotb.start_soon(drive_clock(dut.clk, CORE_MHZ, jitter=self.core_jitter,
                                          rng=random.Random(self.seed + 1))),
            cocotb.start_soon(self._port_clock()),
            cocotb.start_soon(self._core_loop()),
            cocotb.start_soon(self._port_loop()),
        ]

    def stop(self):
        for task in self.tasks:
            task.cancel()

    def stop_port_clock(self):
        self.tasks[1].cancel()

    def start_port_clock(self):
        self.port_start_ps = 0
        self.tasks[1] = cocotb.start_soon(self._port_clock())

    async def _port_clock(self):
        if self.port_start_ps:
            await Timer(self.port_start_ps, unit="ps")
        await drive_clock(self.dut.m_clk, self.port_mhz, phase_ps=self.port_phase_ps,
                          ppm=self.ppm, jitter=self.jitter, rng=random.Random(self.seed + 2))

    # Stimulus

    def add_messages(self, count=None, dwords=None, lengths=None):
        """Queues messages of random length, or of the given dword counts."""
        if lengths is None:
            lengths = [dwords or self.rng.choice([2, 8, 9, 16, 24, 40, 64, 100, 128,
                                                   self.rng.randrange(2, 129)])
                       for _ in range(count)]
        for length in lengths:
            self.source.extend(message_rows(self.rng, length))

    def upset(self, entry, beat, *bits):
        """Flips bits of a bank entry that holds the row of `beat`, and tells the model."""
        self.model.row_upset(beat, flip(entry, *bits))

    def core_reset(self, cycles):
        self.core_reset_left = cycles

    # Core side

    def _bank_free(self):
        value = int(self.dut.bank_free.value)
        return [(value >> (FREE_BITS * bank)) & ((1 << FREE_BITS) - 1) for bank in range(BANKS)]

    def _requests(self, free):
        """Rows requested this cycle, each landing two cycles later, against the free entries
        less the rows still in flight."""
        if not self.source or self.rng.random() >= self.write_share:
            return []
        flight = [0] * BANKS
        for _, rows in self.pipeline:
            for bank, _ in rows:
                flight[bank] += 1
        room = [free[bank] - flight[bank] for bank in range(BANKS)]
        picked = []
        bank = self.session_row % BANKS
        if room[bank] <= 0:
            return []
        picked.append(bank)
        # A word brings an even row and the odd row behind it
        if bank == 0 and len(self.source) > 1 and room[1] > 0 and self.rng.random() < 0.7:
            picked.append(1)
        rows = []
        for bank in picked:
            row = self.source.popleft()
            coded = encode_row(row)
            if self.corrupt is not None:
                coded = self.corrupt(self, row, coded)
            rows.append((bank, coded))
            self.session_row += 1
        return rows

    async def _core_loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.core_cycle += 1
            if self.vary_write_share and self.core_cycle % 64 == 0:
                self.write_share = self.rng.uniform(0.1, 1.0)
            if self.core_hook is not None:
                self.core_hook(self)
            run_now = int(dut.core_run.value)
            free = self._bank_free()
            if run_now:
                assert all(count <= BANK_DEPTH for count in free), f"bank_free {free}"
                for bank, count in enumerate(free):
                    self.free_seen[bank].add(count)

            if self.core_reset_pattern:
                rst_n = self.core_reset_pattern.pop(0)
            else:
                rst_n = 0 if self.core_reset_left > 0 else 1
                if self.core_reset_left > 0:
                    self.core_reset_left -= 1
            dut.rst_n.value = rst_n

            landing = []
            if not rst_n:
                # The receive buffer's requests and the rest of the session go with the reset
                self.pipeline.clear()
                self.source.clear()
                self.session_row = 0
            else:
                # The rows landing now are not in bank_free yet, so they count as in flight
                if run_now:
                    rows = self._requests(free)
                    if rows:
                        self.pipeline.append((self.core_cycle + 2, rows))
                if self.pipeline and self.pipeline[0][0] <= self.core_cycle:
                    landing = self.pipeline.popleft()[1]
            write = 0
            value = self.rng.getrandbits(BANKS * CODED_ROW_BITS)
            for bank, coded in landing:
                write |= 1 << bank
                mask = ((1 << CODED_ROW_BITS) - 1) << (CODED_ROW_BITS * bank)
                value = (value & ~mask) | (coded << (CODED_ROW_BITS * bank))
            dut.bank_write.value = write
            dut.bank_row.value = value

            await ReadOnly()
            run = int(dut.core_run.value)
            pending = int(dut.core_pending.value)
            drop = int(dut.core_drop.value)
            stopped = int(dut.core_stopped.value)
            port_reset = int(dut.core_port_reset.value)
            await RisingEdge(dut.clk)
            now = get_sim_time("ps")
            # core_run may also fall with rst_n, one edge before S rises
            assert not (run and pending), f"core_run and core_pending both high at {now} ps"
            if rst_n:
                assert run == (not pending), \
                    f"core_run {run} with core_pending {pending} at {now} ps"
            self._check_port_reset_bit(now, port_reset)
            if not rst_n and not self.in_core_reset:
                self.reset_edges.append(now)
            self.in_core_reset = not rst_n
            if run and not self.run:
                self.run_rises.append(now)
            self.run, self.pending, self.stopped = run, pending, stopped
            self.drop_pulses += drop
            self.rows_written += len(landing)
            self.model.core_edge(now, rst_n, [coded for _, coded in landing], drop=drop,
                                 stopped=stopped, run=run)

    def _check_port_reset_bit(self, now, bit):
        # The bit follows m_rst_n through a synchronizer, so only settled levels are judged
        settle = 4 * self.core_ps + 2 * self.port_ps
        if self.port_low_since is not None and now - self.port_low_since > settle:
            assert bit, \
                f"core_port_reset low at {now} ps with m_rst_n low since {self.port_low_since}"
        if self.port_low_since is None and now - self.port_high_since > settle:
            assert not bit, f"core_port_reset high at {now} ps with m_rst_n high"

    # Port side

    def _offer(self):
        dut = self.dut
        if not int(dut.m_tvalid.value):
            return None
        return Beat(int(dut.m_tdata.value), int(dut.m_tkeep.value), int(dut.m_tlast.value),
                    int(dut.m_tuser.value))

    def _power_on_rule(self):
        # Low from the first port edge and through the fifth port edge after the reset edge
        if not self.reset_edges or self.core_reset_left > 0 or self.in_core_reset:
            return True
        edges = self.model.flush.port_edges if self.model.flush is not None else 99
        return edges < POWER_ON_PORT_EDGES

    async def _port_loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.m_clk)
            self.port_cycle += 1
            if self.vary_ready_share and self.port_cycle % 50 == 0:
                self.ready_share = self.rng.choice([0.0, 0.3, 0.7, 1.0, 1.0])
            self.offer = self._offer()
            if self.power_on_hold:
                self.power_on_hold = self._power_on_rule()
            if self.port_hook is not None:
                self.port_hook(self)
            if self.power_on_hold:
                rst_n = 0
            else:
                rst_n = 0 if self.port_reset_left > 0 else 1
                if self.port_reset_left > 0:
                    self.port_reset_left -= 1
            if self.ready_force is not None:
                ready = self.ready_force
            else:
                ready = int(self.rng.random() < self.ready_share)
            dut.m_rst_n.value = rst_n
            dut.m_tready.value = ready

            await ReadOnly()
            beat = self._offer()
            self.sampled = beat
            await RisingEdge(dut.m_clk)
            now = get_sim_time("ps")
            if not rst_n:
                if self.port_low_since is None:
                    self.port_low_since = now
                    if not self.power_on_hold:
                        self.port_resets += 1
                self.taken_in_message = 0
            else:
                if self.port_low_since is not None:
                    self.port_high_since = now
                self.port_low_since = None
            if TRACE:
                self.dut._log.info(f"port {now} rst_n {rst_n} ready {ready} offer "
                                   f"{beat.short() if beat else '-'} | {self.model.describe()}")
            self.model.port_edge(now, rst_n, int(beat is not None), ready, beat)
            if rst_n and beat is not None and ready:
                self.taken.append((now, beat))
                self.tuser_beats += beat.user
                self.taken_in_message = 0 if beat.last else self.taken_in_message + 1

    # Waiting

    async def port_falling(self):
        """Upsets are deposited at a falling edge, where every flop is settled, because a value
        read at a rising edge may still be the one before it and would be written back stale."""
        await FallingEdge(self.dut.m_clk)

    async def core_falling(self):
        await FallingEdge(self.dut.clk)

    async def port_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.m_clk)

    async def core_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def until(self, condition, limit_us, what):
        limit = get_sim_time("ps") + limit_us * 1_000_000
        while not condition():
            await RisingEdge(self.dut.clk)
            if get_sim_time("ps") > limit:
                raise AssertionError(f"setup: {what} not reached within {limit_us} us")

    async def running(self, limit_us=20):
        """Waits until the core side runs and the port side surely does."""
        await self.until(lambda: self.run and not self.power_on_hold and self.model.flush is None,
                         limit_us, "the flush end")

    def settled(self):
        """Every row of the source written and offered or dropped."""
        return not self.source and not self.pipeline and not self.model.queue

    async def drain(self, limit_us=200):
        """Lets random traffic run out, then the sink take everything, and checks that nothing
        is owed."""
        self.ready_force = None
        self.port_hook = None
        if not self.vary_ready_share:
            self.ready_share = 0.7
        await self.until(lambda: not self.source and not self.pipeline and self.run, limit_us,
                         "the end of the source")
        self.ready_force = 1
        await self.port_cycles(12 * BANKS * BANK_DEPTH)
        await self.core_cycles(20)
        self.model.finish()


# Upsets
# The crossing's RTL is not read for these. Crossing FIFOs are found as the instances with the
# pointer copies that the crossing FIFO's own test flips (write_copy, read_copy), their storage as
# the array of 4 entries of a row's width inside them, and voted registers as the instances with
# the copies that the voted registers' tests flip (copy0_q to copy2_q).

def _children(handle):
    try:
        return list(handle)
    except TypeError:
        return []


def _has(handle, *names):
    for name in names:
        try:
            getattr(handle, name)
        except AttributeError:
            return False
    return True


def find_instances(handle, *names, depth=3):
    found = []
    for child in _children(handle):
        if _has(child, *names):
            found.append(child)
        elif depth > 1:
            found += find_instances(child, *names, depth=depth - 1)
    return found


def fifo_storage(fifo):
    for child in _children(fifo):
        entries = _children(child)
        if len(entries) == BANK_DEPTH and all(len(entry) == CODED_ROW_BITS for entry in entries
                                              if hasattr(entry, "__len__")):
            return entries
    raise AssertionError(f"setup: no storage of {BANK_DEPTH} x {CODED_ROW_BITS} bits in "
                         f"{fifo._path}")


def banks(dut):
    fifos = find_instances(dut, "write_copy", "read_copy")
    if len(fifos) != BANKS:
        raise AssertionError(f"setup: found {len(fifos)} crossing FIFOs: "
                             f"{[fifo._path for fifo in fifos]}")
    return fifos


def entry_of(dut, coded):
    """Storage entry that holds a row as written, or None."""
    for fifo in banks(dut):
        for entry in fifo_storage(fifo):
            if int(entry.value) == coded:
                return entry
    return None


def entry_holding(dut, data):
    """Storage entry whose data field is `data`, or None."""
    for fifo in banks(dut):
        for entry in fifo_storage(fifo):
            if (int(entry.value) >> DATA_LSB) & ((1 << ROW_BITS) - 1) == data:
                return entry
    return None


def flip(handle, *bits):
    """Flips bits in one write, because a write lands only at the end of the step, and returns
    the new value."""
    value = int(handle.value)
    for bit in bits:
        value ^= 1 << bit
    handle.value = value
    return value


def vote_registers(dut):
    return find_instances(dut, "copy0_q", "copy1_q", "copy2_q", depth=4)


# Copies that sit in plain arrays, not in voted registers: the port state copies, named in the
# egress checker's bind (u_port.state_copy), and the phase copies of the port flush, found as the
# instance with core_copy and port_copy as its checker's bind names them
COPIES = 3


def copy_arrays(dut):
    arrays = []
    try:
        arrays.append(dut.u_port.state_copy)
    except AttributeError:
        pass
    for flush in find_instances(dut, "core_copy", "port_copy"):
        arrays += [flush.core_copy, flush.port_copy]
    return arrays


def copy_values(handle):
    value = handle.value
    if isinstance(value, (list, tuple)):
        return [int(item) for item in value]
    flat = int(value)
    width = len(handle) // COPIES
    return [(flat >> (width * copy)) & ((1 << width) - 1) for copy in range(COPIES)]


def copy_width(handle):
    value = handle.value
    if isinstance(value, (list, tuple)):
        return len(handle[0])
    return len(handle) // COPIES


def flip_copy(handle, copy, bit):
    value = handle.value
    if isinstance(value, (list, tuple)):
        flip(handle[copy], bit)
    else:
        flip(handle, copy * copy_width(handle) + bit)


def synchronizers(dut):
    """Every um_sync instance, found by the stage names that the crossing FIFO's test flips."""
    return find_instances(dut, "first_stage", "sync_out", depth=7)
