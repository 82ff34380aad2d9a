"""Smoke test of the crossing FIFO: random clocks, flushes in the port flush's order, upsets."""

import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, Timer

from cocotb_run import run

SEED = 2603
# Sizes of the unit test. The proof twins run the same cases at the proof's sizes, so the
# cases read the sizes from the FIFO.
WIDTH = 40
DEPTH = 8
COPIES = 3
CORE_PERIOD_PS = 12500
WATCHDOG_US = 400

# Edges a side waits after the other side's last pointer change before it uses the crossed
# pointer, as the flush's phases make it wait
SETTLE_EDGES = 4


class Crossing:
    """The flush order of the port flush, seen from the FIFO, and a scoreboard of the entries."""

    def __init__(self, port_writes):
        self.port_writes = port_writes
        # At power-on the port side only zeroes, because its port reset holds it until then
        self.state = "power_on"
        self.requests = 0
        self.core_edges_since_port_zero = 0
        self.port_edges_since_core_zero = 0
        self.expected = deque()
        self.reads = 0
        self.flushes = 0
        self.full_seen = 0

    def write(self, data):
        self.expected.append(data)

    def read(self, data):
        assert self.expected, "read with nothing written"
        wanted = self.expected.popleft()
        assert data == wanted, f"read {data:#x}, expected {wanted:#x}"
        self.reads += 1


def activity(rng, cycle, current):
    # Each side's share of moving cycles is drawn again every 64 cycles, so both full and empty
    # FIFOs come up at every clock ratio
    if cycle % 64 == 0:
        return rng.uniform(0.05, 1.0)
    return current


async def clock(signals, period_ps, rng):
    # Every half period is drawn again, 2% around the nominal
    half = period_ps // 2
    while True:
        for signal in signals:
            signal.value = 1
        await Timer(int(half * rng.uniform(0.98, 1.02)), unit="ps")
        for signal in signals:
            signal.value = 0
        await Timer(int(half * rng.uniform(0.98, 1.02)), unit="ps")


def side_signals(dut, writes):
    if writes:
        return dut.write_clk, dut.write_zero, dut.write_enable
    return dut.read_clk, dut.read_zero, dut.read_enable


def offer_write(dut, crossing, rng):
    if int(dut.write_full.value):
        crossing.full_seen += 1
        return False
    data = rng.getrandbits(int(dut.WIDTH.value))
    dut.write_data.value = data
    crossing.write(data)
    return True


async def port_side(dut, crossing, rng, cycles):
    clk, zero, enable = side_signals(dut, crossing.port_writes)
    zero_cycles = 0
    share = 0.7
    for cycle in range(cycles):
        share = activity(rng, cycle, share)
        await FallingEdge(clk)
        if int(zero.value):
            # The zero took effect at the edge just passed, and the core side counts from here
            crossing.core_edges_since_port_zero = 0
        zero.value = 0
        enable.value = 0
        if crossing.state == "core_zeroed":
            crossing.port_edges_since_core_zero += 1
            if crossing.port_edges_since_core_zero >= SETTLE_EDGES:
                crossing.state = "run"
        if crossing.state in ("run", "drain", "power_on"):
            if crossing.state != "run" and rng.random() < 0.3:
                # First zero of the flush, and every entry written so far is dropped
                zero.value = 1
                crossing.expected.clear()
                crossing.state = "port_zeroed"
                crossing.core_edges_since_port_zero = 0
                zero_cycles = rng.randrange(1, 4)
                continue
            if crossing.state != "power_on" and rng.random() < share:
                port_move(dut, crossing, rng, enable)
        elif crossing.state == "port_zeroed" and zero_cycles:
            # Zeroing again changes nothing, and the core side waits from the last of them
            zero.value = 1
            crossing.core_edges_since_port_zero = 0
            zero_cycles -= 1


def port_move(dut, crossing, rng, enable):
    if crossing.port_writes:
        if offer_write(dut, crossing, rng):
            enable.value = 1
    elif not int(dut.read_empty.value):
        crossing.read(int(dut.read_data.value))
        enable.value = 1


async def core_side(dut, crossing, rng, cycles):
    clk, zero, enable = side_signals(dut, not crossing.port_writes)
    share = 0.7
    for cycle in range(cycles):
        share = activity(rng, cycle, share)
        await FallingEdge(clk)
        zero.value = 0
        enable.value = 0
        crossing.core_edges_since_port_zero += 1
        if crossing.state == "run" and rng.random() < 0.004:
            crossing.state = "drain"
            crossing.requests += 1
            continue
        if crossing.state == "core_zeroing":
            # The zero took effect at the edge just passed, and the port side counts from here
            crossing.state = "core_zeroed"
            crossing.port_edges_since_core_zero = 0
            crossing.flushes += 1
        if crossing.state == "power_on" and rng.random() < 0.3:
            # Power-on values of the flush's phases can zero the core side before the port
            # side, and the flush's own zero of the core side still follows the port side's
            zero.value = 1
            continue
        if crossing.state == "port_zeroed" and crossing.core_edges_since_port_zero >= SETTLE_EDGES:
            assert not crossing.expected
            zero.value = 1
            crossing.state = "core_zeroing"
            continue
        if crossing.state == "run" and rng.random() < share:
            if crossing.port_writes:
                if not int(dut.read_empty.value):
                    crossing.read(int(dut.read_data.value))
                    enable.value = 1
            elif offer_write(dut, crossing, rng):
                enable.value = 1
        if cycle % 500 == 499:
            dut._log.info(f"cycle {cycle}: state {crossing.state}, {crossing.reads} reads")


async def upsets(dut, rng, count):
    """Flips one pointer copy or synchronizer bit at a time, each long gone before the next."""
    for _ in range(count):
        await Timer(rng.randrange(200, 400) * 1000, unit="ps")
        copy = rng.randrange(COPIES)
        bit = 1 << rng.randrange(int(dut.DEPTH.value).bit_length())
        choice = rng.randrange(4)
        if choice == 0:
            handle = dut.write_copy[copy]
        elif choice == 1:
            handle = dut.read_copy[copy]
        else:
            sync = getattr(dut.g_copy[copy], "u_write_sync" if choice == 2 else "u_read_sync")
            handle = sync.first_stage if rng.random() < 0.5 else sync.sync_out
        handle.value = int(handle.value) ^ bit


async def run_crossing(dut, seed, port_writes, port_period_ps, upset_count=0, tied=False):
    rng = random.Random(seed)
    crossing = Crossing(port_writes)
    port_clock = dut.write_clk if port_writes else dut.read_clk
    core_clock = dut.read_clk if port_writes else dut.write_clk
    for signal in (dut.write_clk, dut.read_clk, dut.write_zero, dut.write_enable, dut.read_zero,
                   dut.read_enable):
        signal.value = 0
    dut.write_data.value = 0
    # The tests share one simulation, so the inputs settle before the clocks start again
    await Timer(1, unit="ns")
    if tied:
        # One clock drives both sides, which the FIFO must still take as asynchronous
        cocotb.start_soon(clock([core_clock, port_clock], CORE_PERIOD_PS, random.Random(seed + 1)))
    else:
        cocotb.start_soon(clock([core_clock], CORE_PERIOD_PS, random.Random(seed + 1)))
        cocotb.start_soon(clock([port_clock], port_period_ps, random.Random(seed + 2)))
    if upset_count:
        cocotb.start_soon(upsets(dut, random.Random(seed + 3), upset_count))
    checked_before = int(dut.u_checker.checked_reads.value)
    port_cycles = 3000 * CORE_PERIOD_PS // port_period_ps
    port = cocotb.start_soon(port_side(dut, crossing, random.Random(seed + 4), port_cycles))
    await core_side(dut, crossing, random.Random(seed + 5), 3000)
    await port
    assert crossing.flushes >= 3, f"only {crossing.flushes} flushes"
    assert crossing.reads > 500, f"only {crossing.reads} reads"
    assert crossing.full_seen > 0, "the FIFO was never full"
    # The checker judged most reads against the true occupancy
    checked = int(dut.u_checker.checked_reads.value) - checked_before
    assert checked > crossing.reads // 2, f"checker judged {checked} of {crossing.reads} reads"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def ingress_fast_port(dut):
    await run_crossing(dut, SEED, port_writes=True, port_period_ps=6250)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def ingress_slow_port(dut):
    await run_crossing(dut, SEED + 10, port_writes=True, port_period_ps=25000)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def egress_fast_port(dut):
    await run_crossing(dut, SEED + 20, port_writes=False, port_period_ps=6250)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def egress_near_core(dut):
    await run_crossing(dut, SEED + 30, port_writes=False, port_period_ps=12507)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def egress_tied_clocks(dut):
    await run_crossing(dut, SEED + 60, port_writes=False, port_period_ps=CORE_PERIOD_PS, tied=True)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def upsets_ingress(dut):
    await run_crossing(dut, SEED + 40, port_writes=True, port_period_ps=6250, upset_count=80)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def upsets_egress(dut):
    await run_crossing(dut, SEED + 50, port_writes=False, port_period_ps=6250, upset_count=80)


RTL = ["lib/um_sync.sv", "lib/um_async_fifo.sv"]
CHECKER = ["dv/checkers/um_async_fifo_checker.sv"]
PARAMETERS = {"WIDTH": WIDTH, "DEPTH": DEPTH}
DEFINES = {"UM_SYNC_RANDOM_DELAY": 1}
CLEAN_CASES = [
    "ingress_fast_port",
    "ingress_slow_port",
    "egress_fast_port",
    "egress_near_core",
    "egress_tied_clocks",
]
UPSET_CASES = ["upsets_ingress", "upsets_egress"]


def test_async_fifo():
    run(name="async_fifo", toplevel="um_async_fifo", rtl=RTL, sources=CHECKER,
        parameters=PARAMETERS, defines=DEFINES, testcase=CLEAN_CASES, shared=True)


def test_async_fifo_upsets():
    run(name="async_fifo", toplevel="um_async_fifo", rtl=RTL, sources=CHECKER,
        parameters=PARAMETERS, defines=DEFINES, testcase=UPSET_CASES, shared=True,
        plusargs=["+um_async_fifo_upsets"])
