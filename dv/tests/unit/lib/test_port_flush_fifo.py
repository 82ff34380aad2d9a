"""Port flush driving a crossing FIFO under random core and port resets, both checkers bound."""

import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from cocotb_run import run

SEED = 4409
CORE_PERIOD_PS = 12500
PORT_PERIODS_PS = {40: 25000, 80: 12500, 160: 6250}
WATCHDOG_US = 800
WIDTH = 8
DEPTH = 4


async def clock(signal, period_ps, rng):
    half = period_ps // 2
    while True:
        signal.value = 1
        await Timer(int(half * rng.uniform(0.98, 1.02)), unit="ps")
        signal.value = 0
        await Timer(int(half * rng.uniform(0.98, 1.02)), unit="ps")


async def side(dut, clk, choice, writes, rng, counts, key):
    """Offers a move in a random share of cycles and counts the moves taken."""
    share = 0.7
    cycle = 0
    while True:
        await FallingEdge(clk)
        cycle += 1
        if cycle % 64 == 0:
            share = rng.uniform(0.1, 1.0)
        enable = dut.core_enable if key == "core" else dut.port_enable
        if int(enable.value):
            counts[key] += 1
            # Core moves before the port side runs again after a flush
            if key == "core" and not int(dut.port_run.value):
                counts["early"] += 1
        choice.value = int(rng.random() < share)
        if writes:
            dut.write_data.value = rng.getrandbits(WIDTH)


async def core_reset(dut, cycles):
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(cycles):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def port_reset(dut, cycles):
    await FallingEdge(dut.port_clk)
    dut.port_rst_n.value = 0
    for _ in range(cycles):
        await FallingEdge(dut.port_clk)
    dut.port_rst_n.value = 1


async def crossing(dut, seed, port_mhz):
    rng = random.Random(seed)
    port_writes = bool(int(dut.PORT_WRITES.value))
    dut.rst_n.value = 0
    dut.port_rst_n.value = 0
    dut.core_choice.value = 0
    dut.port_choice.value = 0
    dut.write_data.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(clock(dut.clk, CORE_PERIOD_PS, random.Random(seed + 1)))
    cocotb.start_soon(clock(dut.port_clk, PORT_PERIODS_PS[port_mhz], random.Random(seed + 2)))

    # Power-on: rst_n for three core cycles, the port reset over four port edges after the
    # reset edge
    await RisingEdge(dut.clk)
    for _ in range(4):
        await RisingEdge(dut.port_clk)
    await FallingEdge(dut.port_clk)
    dut.port_rst_n.value = 1
    await core_reset(dut, 1)

    counts = {"core": 0, "port": 0, "early": 0}
    cocotb.start_soon(side(dut, dut.clk, dut.core_choice, not port_writes,
                           random.Random(seed + 3), counts, "core"))
    cocotb.start_soon(side(dut, dut.port_clk, dut.port_choice, port_writes,
                           random.Random(seed + 4), counts, "port"))
    checked_before = int(dut.u_fifo.u_checker.checked_reads.value)
    flushes = 0
    for _ in range(30):
        for _ in range(rng.randrange(40, 200)):
            await FallingEdge(dut.clk)
        choice = rng.random()
        if choice < 0.6:
            await core_reset(dut, rng.choice((1, 1, 2, 3, 5)))
            flushes += 1
        elif choice < 0.8:
            cocotb.start_soon(port_reset(dut, rng.randrange(1, 6)))
            await core_reset(dut, rng.randrange(1, 3))
            flushes += 1
        else:
            await port_reset(dut, rng.randrange(1, 6))
    for _ in range(300):
        await FallingEdge(dut.clk)
    checked = int(dut.u_fifo.u_checker.checked_reads.value) - checked_before
    dut._log.info(f"{port_mhz} MHz: {flushes} flushes, moves {counts}, {checked} reads checked")
    assert counts["core"] > 300 and counts["port"] > 300, f"too few moves: {counts}"
    assert checked > 300, f"the FIFO's checker judged only {checked} reads"
    if not port_writes:
        assert counts["early"] > 0, "the core side never wrote before the port side ran again"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def port_40(dut):
    await crossing(dut, SEED, 40)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def port_80(dut):
    await crossing(dut, SEED + 10, 80)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def port_160(dut):
    await crossing(dut, SEED + 20, 160)


RTL = ["lib/um_sync.sv", "lib/um_async_fifo.sv", "lib/um_port_flush.sv"]
SOURCES = [
    "dv/checkers/um_async_fifo_checker.sv",
    "dv/checkers/um_port_flush_checker.sv",
    "dv/tests/unit/lib/um_port_flush_fifo_tb.sv",
]
DEFINES = {"UM_SYNC_RANDOM_DELAY": 1}
CASES = ["port_40", "port_80", "port_160"]


def test_port_flush_egress():
    run(name="port_flush_egress", toplevel="um_port_flush_fifo_tb", rtl=RTL, sources=SOURCES,
        parameters={"WIDTH": WIDTH, "DEPTH": DEPTH, "PORT_WRITES": 0}, defines=DEFINES,
        testcase=CASES, shared=True)


def test_port_flush_ingress():
    run(name="port_flush_ingress", toplevel="um_port_flush_fifo_tb", rtl=RTL, sources=SOURCES,
        parameters={"WIDTH": WIDTH, "DEPTH": DEPTH, "PORT_WRITES": 1}, defines=DEFINES,
        testcase=CASES, shared=True)
