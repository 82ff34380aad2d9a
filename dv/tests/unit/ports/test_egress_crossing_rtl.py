"""Egress crossing in simulation, judged by its reference model."""

import random

import cocotb
import pytest

from cocotb_run import REPO_ROOT, run
from egress_bench import (
    COPIES,
    Bench,
    banks,
    copy_arrays,
    copy_values,
    copy_width,
    flip_copy,
    synchronizers,
    entry_holding,
    entry_of,
    flip,
    vote_registers,
)
from cocotb.triggers import Timer
from model.port_egress import CLOSING, CODED_ROW_BITS, DATA_LSB, META_LSB, encode_row

SEED = 4104
WATCHDOG_US = 3000


async def started(dut, seed, port_mhz, **options):
    bench = Bench(dut, seed, port_mhz, **options)
    await bench.start()
    await bench.running()
    return bench


async def traffic(dut, seed, port_mhz, messages=40, **options):
    bench = await started(dut, seed, port_mhz, **options)
    bench.add_messages(messages)
    await bench.drain()
    assert bench.model.counts.messages == messages, bench.model.counts
    # Both banks were full and empty as the core side saw them
    for bank, seen in enumerate(bench.free_seen):
        assert {0, 4} <= seen, f"bank {bank} free counts seen {sorted(seen)}"
    dut._log.info(f"{port_mhz} MHz: {bench.model.counts}")
    bench.stop()
    return bench


# Clock ratios

@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def ratio_40(dut):
    await traffic(dut, SEED, 40)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def ratio_60(dut):
    await traffic(dut, SEED + 1, 60)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def ratio_80_phase(dut):
    await traffic(dut, SEED + 2, 80, port_phase_ps=4700)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def ratio_80_plus_100_ppm(dut):
    await traffic(dut, SEED + 3, 80, ppm=100.0)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def ratio_100(dut):
    await traffic(dut, SEED + 4, 100)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def ratio_160(dut):
    await traffic(dut, SEED + 5, 160)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_ratios_jitter(dut):
    rng = random.Random(SEED + 6)
    for turn in range(3):
        port_mhz = round(rng.uniform(40.0, 160.0), 3)
        await traffic(dut, SEED + 60 + turn, port_mhz, messages=25, jitter=0.02,
                      core_jitter=0.02)


# Rows per core cycle that one class gets with every row committed and the sink always ready,
# from the output table of the plan's throughput section (every change late, mean)
ROWS_PER_CORE_CYCLE = {60: 0.65, 80: 0.74, 100: 0.80, 160: 0.93}


async def throughput(dut, seed, port_mhz):
    bench = await started(dut, seed, port_mhz)
    bench.vary_ready_share = False
    bench.vary_write_share = False
    bench.ready_force = 1
    bench.add_messages(lengths=[128] * 40)
    await bench.until(lambda: len(bench.taken) >= 16, 20, "the first rows")
    first_time, first_count = bench.taken[-1][0], len(bench.taken)
    await bench.until(lambda: len(bench.taken) >= first_count + 200, 100, "200 more rows")
    rows = len(bench.taken) - first_count
    cycles = (bench.taken[-1][0] - first_time) / bench.core_ps
    rate = rows / cycles
    dut._log.info(f"{port_mhz} MHz: {rate:.3f} rows per core cycle")
    await bench.drain()
    assert rate >= ROWS_PER_CORE_CYCLE[port_mhz], (
        f"{rate:.3f} rows per core cycle at {port_mhz} MHz, below "
        f"{ROWS_PER_CORE_CYCLE[port_mhz]}")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def throughput_60(dut):
    await throughput(dut, SEED + 80, 60)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def throughput_80(dut):
    await throughput(dut, SEED + 81, 80)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def throughput_100(dut):
    await throughput(dut, SEED + 82, 100)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def throughput_160(dut):
    await throughput(dut, SEED + 83, 160)


# Port resets alone

def reset_at(bench, trigger, cycles, ready_through):
    """Hook: a port reset of `cycles` cycles in the first port cycle in which `trigger` holds,
    with ready offered in the first cycle after it, and through it if `ready_through`."""
    state = {"left": None, "after": None, "done": False, "ended": False}

    def hook(b):
        if state["done"]:
            return
        if state["ended"]:
            # What the port offered in the first cycle after the reset
            state["after"] = b.sampled
            state["done"] = True
            return
        if state["left"] is None:
            if trigger(b):
                b.port_reset_left = cycles
                state["left"] = cycles
                state["before"] = len(b.taken)
            else:
                return
        if state["left"] > 0:
            b.ready_force = 1 if ready_through else 0
            state["left"] -= 1
            return
        # First cycle after the reset
        b.ready_force = 1
        state["ended"] = True

    bench.port_hook = hook
    return state


async def reset_positions(dut, seed, port_mhz, ready_through):
    bench = await started(dut, seed, port_mhz)
    bench.vary_ready_share = False
    bench.ready_share = 0.7
    drops = 0
    for position in list(range(8)) + ["idle"]:
        for cycles in (1, 3):
            bench.ready_force = None
            bench.add_messages(lengths=[64, 16])
            if position == "idle":
                await bench.until(bench.settled, 100, "an idle port")
                trigger = lambda b: b.offer is None and b.taken_in_message == 0  # noqa: E731
            else:
                trigger = lambda b, p=position: (  # noqa: E731
                    b.offer is not None and b.taken_in_message == p)
            state = reset_at(bench, trigger, cycles, ready_through)
            await bench.until(lambda: state["done"], 100, f"beat {position} offered")
            if position not in ("idle", 0):
                drops += 1
            if position == 0:
                # The reset cut no message, so the beat held is offered in the first cycle after
                assert state["after"] is not None, "no beat offered in the first cycle after"
            bench.port_hook = None
            bench.ready_force = None
            await bench.until(bench.settled, 200, "the messages delivered")
    await bench.drain()
    assert bench.model.counts.drops == drops, bench.model.counts
    assert bench.drop_pulses == drops, f"{bench.drop_pulses} core_drop pulses for {drops} drops"
    assert bench.tuser_beats == 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def port_reset_every_position_40(dut):
    await reset_positions(dut, SEED + 10, 40, ready_through=False)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def port_reset_every_position_80(dut):
    await reset_positions(dut, SEED + 11, 80, ready_through=False)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def port_reset_every_position_160(dut):
    await reset_positions(dut, SEED + 12, 160, ready_through=False)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def port_reset_sink_ready_through_reset(dut):
    await reset_positions(dut, SEED + 13, 100, ready_through=True)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def drops_back_to_back_160(dut):
    """At 160 MHz the sink takes the first beat of every 2-row message and is then reset, so the
    drop count steps as fast as the port allows. Every drop is counted once on the core side."""
    bench = await started(dut, SEED + 14, 160)
    bench.vary_ready_share = False
    bench.ready_force = 1
    messages = 40

    def cut(b):
        if b.taken_in_message == 1 and not b.port_reset_left:
            b.port_reset_left = 1

    bench.port_hook = cut
    bench.add_messages(lengths=[16] * messages)
    await bench.until(bench.settled, 100, "every message cut")
    bench.port_hook = None
    await bench.core_cycles(30)
    assert bench.model.counts.drops == messages, bench.model.counts
    assert bench.drop_pulses == messages, f"{bench.drop_pulses} core_drop pulses"
    bench.add_messages(4)
    await bench.drain()


# Core resets alone

async def core_reset_ready_low(dut, seed, port_mhz, cycles):
    """The sink has taken three beats and holds tready low on the fourth through a core reset
    and the whole flush. It then takes the held beat and the closing beat."""
    bench = await started(dut, seed, port_mhz)
    bench.vary_ready_share = False
    bench.ready_force = 1
    bench.add_messages(lengths=[64, 64])

    def hold(b):
        if b.taken_in_message == 3:
            b.ready_force = 0

    bench.port_hook = hold
    await bench.until(lambda: bench.ready_force == 0 and bench.offer is not None, 50,
                      "the fourth beat offered")
    bench.port_hook = None
    await bench.port_cycles(5)
    held = bench.offer
    resets = len(bench.reset_edges)
    bench.core_reset(cycles)
    await bench.until(lambda: len(bench.reset_edges) > resets, 5, "the reset edge")
    await bench.running()
    await bench.port_cycles(20)
    assert bench.offer == held, "the held beat was not kept through the flush"
    bench.ready_force = 1
    await bench.until(lambda: bench.model.counts.closing, 5, "the closing beat"), bench.model.counts
    assert bench.taken[-1][1] == CLOSING
    bench.add_messages(10)
    await bench.drain()
    assert bench.model.counts.flushes == 1


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def core_reset_1_cycle_sink_ready_low(dut):
    await core_reset_ready_low(dut, SEED + 20, 80, 1)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def core_reset_3_cycles_sink_ready_low(dut):
    await core_reset_ready_low(dut, SEED + 21, 80, 3)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def core_reset_1_cycle_sink_ready_low_40(dut):
    await core_reset_ready_low(dut, SEED + 22, 40, 1)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def core_reset_3_cycles_sink_ready_low_160(dut):
    await core_reset_ready_low(dut, SEED + 23, 160, 3)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def core_reset_random_under_traffic(dut):
    """Core resets of 1 to 3 cycles at random times, the sink random, at three ratios."""
    for turn, port_mhz in enumerate((40, 80, 160)):
        bench = await started(dut, SEED + 30 + turn, port_mhz)
        for _ in range(8):
            bench.add_messages(8)
            await bench.core_cycles(bench.rng.randrange(20, 400))
            bench.core_reset(bench.rng.choice([1, 2, 3]))
            await bench.core_cycles(4)
            await bench.running(50)
        bench.add_messages(8)
        await bench.drain()
        bench.stop()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def two_core_resets_one_cycle_apart(dut):
    """One-cycle core resets with one cycle between them, with a beat held for the sink, at 160
    and 40 MHz: one flush, the held beat and the closing beat, then whole messages."""
    for turn, port_mhz in enumerate((160, 40)):
        bench = await started(dut, SEED + 24 + turn, port_mhz)
        await hold_first_rows(bench, [40], 2)
        bench.core_reset_pattern = [0, 1, 0]
        await bench.core_cycles(6)
        await bench.running()
        bench.ready_force = 1
        await bench.until(lambda: bench.model.counts.closing, 5, "the closing beat")
        assert bench.model.counts.flushes == 1, bench.model.counts
        bench.add_messages(6)
        await bench.drain()
        bench.stop()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def core_reset_as_flush_ends(dut):
    """A second core reset in the cycle after core_run rises, while the port side may still
    show the first flush's done phase. The flush that follows waits for the port again."""
    for turn, port_mhz in enumerate((40, 80, 160)):
        bench = await started(dut, SEED + 26 + turn, port_mhz)
        await hold_first_rows(bench, [40], 1)
        rises = len(bench.run_rises)
        bench.core_reset(1)
        await bench.until(lambda: len(bench.run_rises) > rises, 20, "the first flush end")
        bench.core_reset(1)
        await bench.core_cycles(4)
        await bench.running()
        bench.ready_force = 1
        await bench.until(lambda: bench.model.counts.closing, 5, "the closing beat")
        bench.add_messages(6)
        await bench.drain()
        bench.stop()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def port_reset_while_closing_offered(dut):
    """The closing beat is offered to a sink that holds tready low, and the port is reset: the
    beat is cancelled, nothing is counted and the next messages are whole."""
    bench = await started(dut, SEED + 29, 80)
    await hold_first_rows(bench, [40], 2)
    bench.core_reset(1)
    await bench.core_cycles(3)
    await bench.running()

    def take_held(b):
        b.ready_force = 0 if b.offer == CLOSING else 1

    bench.port_hook = take_held
    await bench.until(lambda: bench.offer == CLOSING, 5, "the closing beat offered")
    bench.port_hook = None
    bench.ready_force = 0
    await bench.port_cycles(4)
    bench.port_reset_left = 2
    await bench.port_cycles(4)
    bench.add_messages(6)
    await bench.drain()
    assert bench.model.counts.closing == 0
    assert bench.drop_pulses == 0


# Overlapping resets

@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def overlapping_resets_random(dut):
    """Port resets of 1 to 12 cycles and core resets of 1 to 3 cycles at random times, also
    inside each other, with the sink random and every ratio drawn."""
    rng = random.Random(SEED + 40)
    for turn in range(4):
        port_mhz = rng.choice([40, 60, 80, 100, 160, round(rng.uniform(40, 160), 2)])
        bench = await started(dut, SEED + 41 + turn, port_mhz, jitter=0.02)
        for _ in range(40):
            if bench.run and len(bench.source) < 20:
                bench.add_messages(4)
            await bench.core_cycles(rng.randrange(1, 60))
            if rng.random() < 0.6:
                bench.port_reset_left = rng.randrange(1, 13)
            else:
                bench.core_reset(rng.randrange(1, 4))
        await bench.core_cycles(20)
        await bench.running(50)
        bench.add_messages(4)
        await bench.drain()
        dut._log.info(f"{port_mhz} MHz: {bench.model.counts}")
        bench.stop()


# Directed cases

@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def port_reset_then_core_reset(dut):
    """An 8-beat message with 3 beats taken, a one-cycle port reset and a core reset before the
    rest of the message has landed: counted once, no closing beat, the next session whole."""
    bench = await started(dut, SEED + 50, 80)
    bench.vary_ready_share = False
    bench.ready_force = 1
    bench.add_messages(lengths=[64])
    rest = [bench.source.pop() for _ in range(3)]
    assert rest
    state = reset_at(bench, lambda b: b.taken_in_message == 3 and b.offer is not None, 1, False)
    await bench.until(lambda: state["done"], 50, "beat 3 offered")
    await bench.core_cycles(20)
    bench.core_reset(1)
    await bench.core_cycles(3)
    await bench.running()
    bench.add_messages(6)
    await bench.drain()
    assert bench.drop_pulses == 1
    assert bench.tuser_beats == 0
    assert bench.model.counts.messages == 6


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def drop_count_cleared_by_one_cycle_core_reset(dut):
    """Two messages dropped by port resets, then a one-cycle core reset: no drop is reported
    after it."""
    bench = await started(dut, SEED + 51, 80)
    bench.vary_ready_share = False
    bench.ready_force = 1
    for _ in range(2):
        bench.add_messages(lengths=[64])
        state = reset_at(bench, lambda b: b.taken_in_message == 2 and b.offer is not None, 1,
                         False)
        await bench.until(lambda: state["done"], 50, "beat 2 offered")
        await bench.until(bench.settled, 50, "the drop")
    await bench.core_cycles(20)
    assert bench.drop_pulses == 2
    bench.core_reset(1)
    await bench.core_cycles(3)
    await bench.running()
    await bench.core_cycles(300)
    assert bench.drop_pulses == 2
    bench.add_messages(4)
    await bench.drain()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def port_clock_starts_late(dut):
    """The port clock first ticks 1 us after rst_n rises, with the port reset held for its
    first cycles: the core side waits, nothing is offered before the flush is done, and the
    first messages are whole with no closing beat."""
    bench = Bench(dut, SEED + 52, 40, port_start_ps=1_037_500)
    await bench.start()
    await bench.core_cycles(60)
    assert not bench.run, "core_run high with the port clock stopped"
    assert bench.pending, "core_pending low with the port clock stopped"
    await bench.running(20)
    bench.add_messages(10)
    await bench.drain()
    assert bench.tuser_beats == 0


async def power_on_ones(dut, seed, port_mhz, port_start_ps):
    """Every copy of the output register and of the port state is set to ones just after
    power-on, so the valid flag is set over a beat of ones. Nothing may be offered before the
    first flush is done."""
    bench = Bench(dut, seed, port_mhz, port_phase_ps=0, port_start_ps=port_start_ps)
    await bench.start()
    await Timer(1, unit="ns")
    targets = [getattr(register, f"copy{copy}_q") for register in vote_registers(dut)
               if "drops" not in register._name for copy in range(COPIES)]
    try:
        targets.append(dut.u_port.state_copy)
    except AttributeError:
        pass
    for handle in targets:
        handle.value = (1 << len(handle)) - 1
    await bench.running(20)
    bench.add_messages(10)
    await bench.drain()
    assert bench.tuser_beats == 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def power_on_valid_set_160(dut):
    await power_on_ones(dut, SEED + 90, 160, 0)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def power_on_valid_set_40_late_clock(dut):
    await power_on_ones(dut, SEED + 91, 40, 1_037_500)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def port_clock_stops_mid_message(dut):
    """The port clock stops after the sink took two beats of a message, and a core reset comes
    while it is stopped: the flush waits and core_run stays low. When the clock returns the
    flush ends, the message is closed with the closing beat and the next messages are whole."""
    bench = await started(dut, SEED + 92, 80)
    bench.vary_ready_share = False
    bench.ready_force = 1
    bench.add_messages(lengths=[64, 64])
    await bench.until(lambda: bench.taken_in_message == 2, 20, "two beats taken")
    bench.stop_port_clock()
    await bench.core_cycles(40)
    bench.core_reset(2)
    await bench.core_cycles(200)
    assert not bench.run and bench.pending, "the flush ended with the port clock stopped"
    bench.start_port_clock()
    await bench.running(20)
    await bench.until(lambda: bench.model.counts.closing, 5, "the closing beat")
    bench.add_messages(6)
    await bench.drain()


async def hold_first_rows(bench, lengths, taken):
    """Queues messages, lets the sink take `taken` beats of the first and then hold tready low
    with the next beat offered, and waits until every row has landed."""
    bench.vary_ready_share = False
    bench.ready_force = 1 if taken else 0
    rows = []
    for length in lengths:
        before = len(bench.source)
        bench.add_messages(lengths=[length])
        rows += list(bench.source)[before:]

    def hold(b):
        if b.taken_in_message == taken:
            b.ready_force = 0

    if taken:
        bench.port_hook = hold
    await bench.until(lambda: bench.ready_force == 0 and bench.offer is not None
                      and not bench.source and not bench.pipeline, 50, "the rows landed")
    bench.port_hook = None
    await bench.port_cycles(8)
    return rows


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def bank_bit_flip_corrected(dut):
    """Row 40 of a 3-row message is held for the sink, and bit 77 of row 41 flips in its bank.
    Row 41 is corrected as it moves. Again with the flip in the port cycle of the move."""
    bench = await started(dut, SEED + 53, 80)
    bench.add_messages(5)
    await bench.until(bench.settled, 50, "the first messages")
    for in_move_cycle in (False, True):
        rows = await hold_first_rows(bench, [24], 0)
        entry = entry_of(dut, encode_row(rows[1]))
        assert entry is not None, "setup: row 41 not found in a bank"
        if in_move_cycle:
            # The sink takes row 40 at the next rising edge, where row 41 would move
            bench.ready_force = 1
        held_before = int(dut.u_checker.held_moves.value)
        await bench.port_falling()
        bench.upset(entry, rows[1].beat, DATA_LSB + 77)
        if not in_move_cycle:
            await bench.port_cycles(3)
        bench.ready_force = 1
        await bench.until(bench.settled, 50, "the message delivered")
        # The checker counts the cycles in which a changed syndrome held the head
        if in_move_cycle:
            held = int(dut.u_checker.held_moves.value) - held_before
            assert held >= 1, "the flip in the cycle of the move held nothing"
    await bench.drain()


async def stopped_port(bench, dut, bits):
    """Row 41 of a 3-row message gets `bits` flipped in its bank while row 40 is held for the
    sink, and the sink then takes row 40."""
    rows = await hold_first_rows(bench, [24, 16], 0)
    await bench.port_falling()
    entry = entry_of(dut, encode_row(rows[1]))
    assert entry is not None, "setup: row 41 not found in a bank"
    bench.upset(entry, rows[1].beat, *bits)
    bench.ready_force = 1
    await bench.port_cycles(40)
    await bench.core_cycles(20)
    return rows


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def bank_double_flip_stops_port(dut):
    """Two bits of one group of row 41 flip: the port takes row 40 and stops, core_stopped
    rises and stays, and a core reset flushes the rows and sends the closing beat."""
    bench = await started(dut, SEED + 54, 80)
    await stopped_port(bench, dut, (DATA_LSB + 77, DATA_LSB + 90))
    assert bench.stopped, "core_stopped low in front of a row that cannot be corrected"
    assert bench.offer is None
    bench.core_reset(1)
    await bench.core_cycles(3)
    await bench.running()
    await bench.port_cycles(10)
    assert bench.model.counts.closing == 1, bench.model.counts
    assert not bench.stopped
    bench.add_messages(6)
    await bench.drain()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def port_reset_while_stopped(dut):
    """A port reset while the port is stopped: the message is counted, the drop stops in front
    of the same row, core_stopped stays, and the core reset sends no closing beat."""
    bench = await started(dut, SEED + 55, 80)
    await stopped_port(bench, dut, (META_LSB, META_LSB + 1))
    assert bench.stopped
    bench.port_reset_left = 2
    await bench.core_cycles(30)
    assert bench.drop_pulses == 1
    assert bench.stopped
    bench.core_reset(1)
    await bench.core_cycles(3)
    await bench.running()
    await bench.port_cycles(10)
    assert bench.model.counts.closing == 0
    bench.add_messages(6)
    await bench.drain()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def poisoned_row_stops_port(dut):
    """A row that lands poisoned stops the port in front of it."""
    def poison_third(bench, row, coded):
        bench.rows_seen = getattr(bench, "rows_seen", 0) + 1
        return encode_row(row, poison=True) if bench.rows_seen == 3 else coded

    bench = await started(dut, SEED + 56, 160)
    bench.corrupt = poison_third
    bench.ready_force = 1
    bench.vary_ready_share = False
    bench.add_messages(lengths=[40, 16])
    await bench.core_cycles(80)
    assert bench.stopped
    assert len(bench.taken) == 2
    bench.core_reset(3)
    await bench.core_cycles(4)
    await bench.running()
    bench.corrupt = None
    bench.add_messages(4)
    await bench.drain()
    assert bench.model.counts.closing == 1


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def voted_copy_flips(dut):
    """One copy of a voted register flips one bit at a time while the sink holds a beat, which
    covers a copy of the output register's data, TLAST, TUSER and valid flag and of the port
    state. The offer does not change and the copies agree again two edges later."""
    bench = await started(dut, SEED + 57, 80)
    registers = vote_registers(dut)
    assert registers, "setup: no voted register found"
    dut._log.info(f"voted registers: {[register._path for register in registers]}")
    flips = 0
    for register in registers:
        width = len(register.copy0_q)
        bits = range(width) if width <= 64 else bench.rng.sample(range(width), 24)
        await hold_first_rows(bench, [40], 1)
        core_side = "drops" in register._name
        for bit in bits:
            copy = getattr(register, f"copy{bench.rng.randrange(3)}_q")
            await (bench.core_falling() if core_side else bench.port_falling())
            flip(copy, bit)
            flips += 1
            await bench.port_cycles(2)
            await bench.core_cycles(2)
            values = [int(getattr(register, f"copy{index}_q").value) for index in range(3)]
            assert values.count(values[0]) == 3, f"{register._path} bit {bit} not scrubbed"
        bench.ready_force = 1
        await bench.until(bench.settled, 50, "the message delivered")
    arrays = copy_arrays(dut)
    dut._log.info(f"copy arrays: {[array._path for array in arrays]}")
    for array in arrays:
        await hold_first_rows(bench, [40], 1)
        core_side = array._name.startswith("core")
        for bit in range(copy_width(array)):
            await (bench.core_falling() if core_side else bench.port_falling())
            flip_copy(array, bench.rng.randrange(COPIES), bit)
            flips += 1
            await bench.port_cycles(2)
            await bench.core_cycles(2)
            values = copy_values(array)
            assert values.count(values[0]) == COPIES, f"{array._path} bit {bit} not scrubbed"
        bench.ready_force = 1
        await bench.until(bench.settled, 50, "the message delivered")
    await bench.drain()
    dut._log.info(f"{flips} copy flips")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def synchronizer_flips_under_traffic(dut):
    """One bit of one synchronizer stage flips now and then under random traffic and random
    port resets. Every value that crosses is kept in three copies, so each flip is outvoted.
    The synchronizer of the port reset status bit has one copy and is left out."""
    for turn, port_mhz in enumerate((40, 160)):
        bench = await started(dut, SEED + 66 + turn, port_mhz)
        stages = [sync for sync in synchronizers(dut) if "port_reset" not in sync._path]
        assert stages, "setup: no synchronizer found"
        dut._log.info(f"{len(stages)} synchronizers")
        bench.add_messages(30)
        flips = 0
        while bench.source or bench.pipeline:
            await bench.port_cycles(bench.rng.randrange(2, 9))
            if bench.rng.random() < 0.1:
                bench.port_reset_left = bench.rng.randrange(1, 4)
            sync = bench.rng.choice(stages)
            stage = sync.first_stage if bench.rng.random() < 0.5 else sync.sync_out
            await bench.core_falling()
            flip(stage, bench.rng.randrange(len(stage)))
            flips += 1
        await bench.drain()
        bench.stop()
        assert flips > 20, f"only {flips} flips"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def core_reset_with_upsets_in_flush(dut):
    """Rows 10 to 13 wait in the banks and row 9 is offered to a sink holding tready low when a
    core reset comes. During the flush a bit of row 12, one copy of a read pointer and one copy
    of each voted register flip. Row 9 stays offered, then the closing beat follows."""
    bench = await started(dut, SEED + 58, 80)
    rows = await hold_first_rows(bench, [72], 1)
    bench.core_reset(1)
    await bench.core_cycles(3)
    await bench.port_falling()
    entry = entry_of(dut, encode_row(rows[3]))
    if entry is not None:
        flip(entry, DATA_LSB + 5)
    fifo = banks(dut)[0]
    copy = bench.rng.randrange(3)
    flip_copy(fifo.read_copy, copy, 0)
    for register in vote_registers(dut):
        flip(getattr(register, "copy1_q"), bench.rng.randrange(len(register.copy1_q)))
    # Every bit of one copy of the port state, the stop flag among them, one a port cycle
    state = copy_arrays(dut)[0]
    for bit in range(copy_width(state)):
        await bench.port_falling()
        flip_copy(state, 1, bit)
    await bench.running()
    await bench.port_cycles(10)
    assert bench.offer is not None, "row 9 not offered after the flush"
    bench.ready_force = 1
    await bench.until(lambda: bench.model.counts.closing, 5, "the closing beat")
    bench.add_messages(6)
    await bench.drain()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def long_port_reset_with_upsets(dut):
    """The port is reset for ten cycles with the first beat of a message held and no message
    open. A copy of a voted register flips in the reset's fifth cycle and one bit of the next
    row flips in its bank: the beat is offered unchanged after the reset and the next row
    corrected. Then again with two bits of one group of that row, and the port stops after
    the reset."""
    bench = await started(dut, SEED + 59, 80)
    for bits in ((DATA_LSB + 130,), (DATA_LSB + 130, DATA_LSB + 140)):
        rows = await hold_first_rows(bench, [24, 16], 0)
        state = reset_at(bench, lambda b: True, 10, False)
        await bench.port_cycles(6)
        await bench.port_falling()
        for register in vote_registers(dut):
            flip(getattr(register, "copy2_q"), bench.rng.randrange(len(register.copy2_q)))
        entry = entry_of(dut, encode_row(rows[1]))
        assert entry is not None, "setup: the next row not found in a bank"
        bench.upset(entry, rows[1].beat, *bits)
        bench.ready_force = 0
        await bench.until(lambda: state["done"], 5, "the end of the reset")
        bench.port_hook = None
        assert state["after"] == rows[0].beat, \
            "the held beat is not offered unchanged in the first cycle after the reset"
        bench.ready_force = 1
        if len(bits) == 1:
            await bench.until(bench.settled, 50, "the messages delivered")
        else:
            await bench.core_cycles(40)
            assert bench.stopped
            bench.core_reset(1)
            await bench.core_cycles(3)
            await bench.running()
    bench.add_messages(4)
    await bench.drain()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def core_reset_then_port_reset_held_last(dut):
    """The sink took row 40 and holds tready low on row 41, the TLAST beat. A core reset comes,
    and inside the flush the port is reset for two cycles. Nothing is offered until the flush is
    done, and row 41 is never taken as a message of its own."""
    bench = await started(dut, SEED + 60, 40)
    await hold_first_rows(bench, [16], 1)
    reset_edges = len(bench.reset_edges)
    bench.core_reset(3)
    await bench.until(lambda: len(bench.reset_edges) > reset_edges, 5, "the reset edge")
    await bench.port_cycles(3)
    bench.port_reset_left = 2
    await bench.port_cycles(3)
    if bench.run:
        raise AssertionError("setup: the flush was done before the port reset ended")
    await bench.running()
    bench.ready_force = 1
    await bench.port_cycles(20)
    assert not any(t > bench.reset_edges[-1] for t, _ in bench.taken), \
        "a beat was taken after the port reset in the flush"
    bench.add_messages(4)
    await bench.drain()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def flush_slow_port_banks_full(dut):
    """A 40 MHz port holds rows in both banks, three written into bank 0, when a core reset
    comes. The port side must not run before it sees the zeroed pointers, so none of the old
    rows is offered after the flush. Repeated over many phases."""
    bench = await started(dut, SEED + 61, 40, jitter=0.02)
    for _ in range(24):
        await hold_first_rows(bench, [48], 0)
        bench.core_reset(bench.rng.choice([1, 3]))
        await bench.core_cycles(bench.rng.randrange(3, 6))
        await bench.running()
        bench.ready_force = 1
        await bench.port_cycles(6)
        bench.ready_force = None
        await bench.core_cycles(bench.rng.randrange(1, 20))
    bench.add_messages(4)
    await bench.drain()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def port_reset_after_flush_with_held_beat(dut):
    """The sink took a middle beat and holds tready low on the next one through a core reset.
    After the flush is done, the port is reset. The held beat belongs to the message the core
    reset cut, which the sink has now forgotten, so it is not offered, nothing is counted and
    the next session's messages are whole."""
    bench = await started(dut, SEED + 62, 80)
    await hold_first_rows(bench, [40], 1)
    bench.core_reset(1)
    await bench.core_cycles(3)
    await bench.running()
    await bench.port_cycles(20)
    bench.port_reset_left = 2
    await bench.port_cycles(4)
    bench.add_messages(6)
    await bench.drain()
    assert bench.drop_pulses == 0
    assert bench.model.counts.messages == 6


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def bank_bit_flips_under_traffic(dut):
    """One bit of a waiting row flips in its bank now and then under random traffic, at most
    once per row, at 40, 80 and 160 MHz."""
    for turn, port_mhz in enumerate((40, 80, 160)):
        bench = await started(dut, SEED + 63 + turn, port_mhz)
        bench.add_messages(30)
        done = set()
        flips = 0
        while bench.source or bench.pipeline:
            await bench.port_cycles(bench.rng.randrange(3, 12))
            waiting = [beat for beat in bench.model.queue
                       if beat is not None and beat.data not in done]
            if not waiting:
                continue
            beat = bench.rng.choice(waiting)
            done.add(beat.data)
            await bench.port_falling()
            entry = entry_holding(dut, beat.data)
            if entry is not None:
                bench.upset(entry, beat, bench.rng.randrange(CODED_ROW_BITS))
                flips += 1
        await bench.drain()
        bench.stop()
        assert flips > 10, f"only {flips} flips"


# pytest entries

FILELIST = ["ports/um_egress.f"]
FIFO_CHECKER = "dv/checkers/um_async_fifo_checker.sv"
RESET_SEEN = "dv/checkers/um_reset_seen.sv"
OWN_CHECKERS = ["dv/checkers/um_port_flush_checker.sv", "dv/checkers/um_egress_crossing_checker.sv"]
UPSET_PLUSARGS = ["+um_async_fifo_upsets", "+um_egress_crossing_upsets", "+um_port_flush_upsets"]
DEFINES = {"UM_SYNC_RANDOM_DELAY": 1}

CLEAN = [
    "ratio_40",
    "ratio_60",
    "ratio_80_phase",
    "ratio_80_plus_100_ppm",
    "ratio_100",
    "ratio_160",
    "random_ratios_jitter",
    "port_reset_every_position_40",
    "port_reset_every_position_80",
    "port_reset_every_position_160",
    "port_reset_sink_ready_through_reset",
    "drops_back_to_back_160",
    "core_reset_1_cycle_sink_ready_low",
    "core_reset_3_cycles_sink_ready_low",
    "core_reset_1_cycle_sink_ready_low_40",
    "core_reset_3_cycles_sink_ready_low_160",
    "core_reset_random_under_traffic",
    "two_core_resets_one_cycle_apart",
    "core_reset_as_flush_ends",
    "port_reset_while_closing_offered",
    "overlapping_resets_random",
    "port_reset_then_core_reset",
    "drop_count_cleared_by_one_cycle_core_reset",
    "port_clock_starts_late",
    "poisoned_row_stops_port",
    "core_reset_then_port_reset_held_last",
    "flush_slow_port_banks_full",
    "port_reset_after_flush_with_held_beat",
    "throughput_60",
    "throughput_80",
    "throughput_100",
    "throughput_160",
    "power_on_valid_set_160",
    "power_on_valid_set_40_late_clock",
    "port_clock_stops_mid_message",
]
UPSETS = [
    "bank_bit_flip_corrected",
    "bank_double_flip_stops_port",
    "port_reset_while_stopped",
    "voted_copy_flips",
    "synchronizer_flips_under_traffic",
    "core_reset_with_upsets_in_flush",
    "long_port_reset_with_upsets",
    "bank_bit_flips_under_traffic",
]

# Cases that fail against the design, each with the failure it raises last
LISTED = {}


def sources(with_fifo_checker):
    found = [path for path in OWN_CHECKERS if (REPO_ROOT / path).is_file()]
    return ([FIFO_CHECKER] if with_fifo_checker else []) + [RESET_SEEN] + found


def cases(names):
    return [
        pytest.param(name, marks=pytest.mark.xfail(raises=LISTED[name][0], strict=True,
                                                     reason=LISTED[name][1]))
        if name in LISTED else name
        for name in names
    ]


@pytest.mark.parametrize("testcase", cases(CLEAN))
def test_egress_crossing(testcase):
    run(name="egress_crossing_model", toplevel="um_egress_crossing", filelists=FILELIST,
        sources=sources(True),
        defines=DEFINES, testcase=testcase, shared=True,
        listed=LISTED[testcase][0] if testcase in LISTED else None)


# The crossing FIFO's checker compares every entry read with the one written, so the cases that
# flip stored bits or pointer copies build without it
@pytest.mark.parametrize("testcase", cases(UPSETS))
def test_egress_crossing_upsets(testcase):
    run(name="egress_crossing_model_upsets", toplevel="um_egress_crossing", filelists=FILELIST,
        sources=sources(False), defines=DEFINES, testcase=testcase, shared=True,
        plusargs=UPSET_PLUSARGS,
        listed=LISTED[testcase][0] if testcase in LISTED else None)
