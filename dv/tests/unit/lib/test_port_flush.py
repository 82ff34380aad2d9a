"""Port flush: core and port resets, stopped and late port clocks, ratios and single upsets."""

import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

from cocotb_run import run

SEED = 3107
CORE_PERIOD_PS = 12500
PORT_PERIODS_PS = {40: 25000, 80: 12500, 160: 6250, 320: 3125}
WATCHDOG_US = 600
COPIES = 3
# A flush takes a few crossings each way, and we allow this many cycles of the slower clock
FLUSH_LIMIT_CYCLES = 60
# Port edges that the port reset covers after the reset edge at power-on, which are the first
# edges of a port clock that starts late. The tests hold it for exactly the rule's three.
POWER_ON_PORT_RESET = 3


class PortClock:
    """A clock whose half periods are drawn 2% around the nominal, and which can stop."""

    def __init__(self, signal, period_ps, rng):
        self.signal = signal
        self.period_ps = period_ps
        self.rng = rng
        self.running = True
        self.edges = 0

    async def drive(self):
        half = self.period_ps // 2
        self.signal.value = 0
        while True:
            if not self.running:
                await Timer(half, unit="ps")
                continue
            self.signal.value = 1
            self.edges += 1
            await Timer(int(half * self.rng.uniform(0.98, 1.02)), unit="ps")
            self.signal.value = 0
            await Timer(int(half * self.rng.uniform(0.98, 1.02)), unit="ps")


class Watch:
    """Cycle-by-cycle record of both sides, sampled in the middle of each cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.core = []
        self.port = []

    async def core_side(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.core.append((get_sim_time(unit="ps"), int(self.dut.rst_n.value),
                              int(self.dut.core_zero.value), int(self.dut.core_run.value),
                              int(self.dut.core_pending.value)))

    async def port_side(self):
        while True:
            await FallingEdge(self.dut.port_clk)
            self.port.append((get_sim_time(unit="ps"), int(self.dut.port_rst_n.value),
                              int(self.dut.port_zero.value), int(self.dut.port_run.value),
                              int(self.dut.port_pending.value)))

    def core_since(self, start):
        return [row for row in self.core if row[0] >= start]

    def port_since(self, start):
        return [row for row in self.port if row[0] >= start]


class Bench:
    def __init__(self, dut, seed, port_mhz):
        self.dut = dut
        self.rng = random.Random(seed)
        self.core_clock = PortClock(dut.clk, CORE_PERIOD_PS, random.Random(seed + 1))
        self.port_clock = PortClock(dut.port_clk, PORT_PERIODS_PS[port_mhz],
                                    random.Random(seed + 2))
        self.watch = Watch(dut)

    async def start(self, port_running=True):
        self.dut.rst_n.value = 0
        self.dut.port_rst_n.value = 0
        self.port_clock.running = port_running
        cocotb.start_soon(self.core_clock.drive())
        cocotb.start_soon(self.port_clock.drive())
        cocotb.start_soon(self.watch.core_side())
        cocotb.start_soon(self.watch.port_side())

    async def core_cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def port_cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.port_clk)

    async def power_on(self, reset_cycles=3):
        """rst_n low for reset_cycles core cycles, the port reset through the power-on rule."""
        self.dut.rst_n.value = 0
        self.dut.port_rst_n.value = 0
        await RisingEdge(self.dut.clk)
        if self.port_clock.running:
            cocotb.start_soon(self.release_port_reset(POWER_ON_PORT_RESET))
        await self.core_cycles(reset_cycles)
        self.dut.rst_n.value = 1

    async def release_port_reset(self, port_edges):
        for _ in range(port_edges):
            await RisingEdge(self.dut.port_clk)
        await FallingEdge(self.dut.port_clk)
        self.dut.port_rst_n.value = 1

    async def core_reset(self, cycles):
        """rst_n low for cycles core cycles, from the middle of a cycle. Returns its start."""
        await FallingEdge(self.dut.clk)
        start = get_sim_time(unit="ps")
        self.dut.rst_n.value = 0
        await self.core_cycles(cycles)
        self.dut.rst_n.value = 1
        return start

    async def port_reset(self, cycles):
        await FallingEdge(self.dut.port_clk)
        self.dut.port_rst_n.value = 0
        await self.port_cycles(cycles)
        self.dut.port_rst_n.value = 1

    async def wait_running(self, label):
        """Waits until both sides run, within the flush limit of the slower clock."""
        slow = max(self.core_clock.period_ps, self.port_clock.period_ps)
        limit = slow * FLUSH_LIMIT_CYCLES
        waited = 0
        while waited < limit:
            if (int(self.dut.core_run.value) and int(self.dut.port_run.value)
                    and int(self.dut.port_rst_n.value) and int(self.dut.rst_n.value)):
                # The watch samples both sides once more
                await self.port_cycles(1)
                await self.core_cycles(1)
                return
            await Timer(slow // 4, unit="ps")
            waited += slow // 4
        raise AssertionError(f"{label}: the flush did not end within {FLUSH_LIMIT_CYCLES} cycles")

    def check_flush(self, start, label, zero_episodes=1):
        """Order of one flush from a running state: the port side zeroes first, the core side
        zeroes in one episode, and the port side runs again only after the core side's zero."""
        core = self.watch.core_since(start)
        port = self.watch.port_since(start)
        port_zeros = [row[0] for row in port if row[2]]
        core_zeros = [row[0] for row in core if row[2]]
        assert port_zeros, f"{label}: the port side never zeroed"
        assert core_zeros, f"{label}: the core side never zeroed"
        assert port_zeros[0] < core_zeros[0], f"{label}: the core side zeroed first"
        episodes = sum(1 for before, after in zip(core, core[1:]) if after[2] and not before[2])
        episodes += 1 if core and core[0][2] else 0
        assert episodes == zero_episodes, f"{label}: {episodes} core zero episodes"
        first_run = [row[0] for row in port if row[3] and row[0] > core_zeros[-1]]
        late_runs = [row[0] for row in port if row[3] and core_zeros[0] < row[0] < core_zeros[-1]]
        assert first_run, f"{label}: the port side did not run after the core side's zero"
        assert not late_runs, f"{label}: the port side ran while the core side zeroed"
        # The core side's pending flag was raised for the flush
        assert any(row[4] for row in core), f"{label}: core_pending never set"


async def power_on_quiet(dut, bench, port_running=True):
    """Both resets low and every crossing flop drawn again while no clock moves, then the
    clocks start."""
    dut.rst_n.value = 0
    dut.port_rst_n.value = 0
    await Timer(1, unit="ns")
    power_on_state(dut, bench.rng)
    await Timer(1, unit="ns")
    await bench.start(port_running)


async def started(dut, seed, port_mhz, reset_cycles=3):
    bench = Bench(dut, seed, port_mhz)
    await power_on_quiet(dut, bench)
    await bench.power_on(reset_cycles)
    await bench.wait_running("power-on")
    return bench


async def flush_at(bench, cycles, label):
    await bench.core_cycles(bench.rng.randrange(5, 20))
    start = await bench.core_reset(cycles)
    await bench.wait_running(label)
    bench.check_flush(start, label)


# Core resets of one and of several cycles at each port clock
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def core_reset_lengths(dut):
    for port_mhz in (40, 80, 160):
        bench = await started(dut, SEED + port_mhz, port_mhz)
        for cycles in (1, 3, 7, 1, 2):
            await flush_at(bench, cycles, f"{port_mhz} MHz, {cycles}-cycle reset")
        await bench.core_cycles(5)
        # The next case starts its own clocks from a new power-on
        bench.core_clock.running = False
        bench.port_clock.running = False
        await Timer(CORE_PERIOD_PS * 4, unit="ps")


# Two one-cycle core resets one cycle apart make one flush
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def two_core_resets(dut):
    for port_mhz in (40, 160):
        bench = await started(dut, SEED + 10 + port_mhz, port_mhz)
        await bench.core_cycles(10)
        start = await bench.core_reset(1)
        await bench.core_cycles(1)
        await bench.core_reset(1)
        await bench.wait_running(f"{port_mhz} MHz, two resets")
        bench.check_flush(start, f"{port_mhz} MHz, two resets")
        bench.core_clock.running = False
        bench.port_clock.running = False
        await Timer(CORE_PERIOD_PS * 4, unit="ps")


# A core reset while the previous flush is being released: right after the core side's zero,
# while G steps, and while the port side waits for its second view of G = D = R
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def core_reset_in_release(dut):
    for port_mhz in (40, 80, 160):
        for delay in range(4):
            bench = await started(dut, SEED + 20 + port_mhz + delay, port_mhz)
            await bench.core_cycles(5)
            start = await bench.core_reset(1)
            while not int(dut.core_zero.value):
                await FallingEdge(dut.clk)
            await bench.core_cycles(delay)
            await bench.core_reset(1)
            await bench.wait_running(f"{port_mhz} MHz, reset {delay} cycles into the release")
            # The second reset either starts a second flush or, when the port side had not yet
            # answered, joins the first, so the core side zeroes in one or two episodes
            core = bench.watch.core_since(start)
            episodes = sum(1 for before, after in zip(core, core[1:]) if after[2] and not before[2])
            assert episodes in (1, 2), f"{port_mhz} MHz, delay {delay}: {episodes} episodes"
            bench.core_clock.running = False
            bench.port_clock.running = False
            await Timer(CORE_PERIOD_PS * 4, unit="ps")


# A port reset during a flush holds the port side: it neither zeroes nor answers
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def port_reset_in_flush(dut):
    for port_mhz in (40, 160):
        bench = await started(dut, SEED + 30 + port_mhz, port_mhz)
        await bench.core_cycles(10)
        start = await bench.core_reset(2)
        await bench.port_cycles(1)
        await bench.port_reset(20)
        # While the port reset is low the core side must not have zeroed, because the port side
        # cannot answer
        held = [row for row in bench.watch.port_since(start) if not row[1]]
        assert held and not any(row[2] for row in held), "port side zeroed in its reset"
        await bench.wait_running(f"{port_mhz} MHz, port reset in a flush")
        bench.check_flush(start, f"{port_mhz} MHz, port reset in a flush")
        # A port reset outside a flush starts none
        before = len([row for row in bench.watch.core if row[2]])
        await bench.port_reset(3)
        await bench.core_cycles(20)
        assert len([row for row in bench.watch.core if row[2]]) == before, "port reset flushed"
        assert int(dut.core_run.value) and int(dut.port_run.value)
        bench.core_clock.running = False
        bench.port_clock.running = False
        await Timer(CORE_PERIOD_PS * 4, unit="ps")


# A stopped port clock holds its flush and no other, and the flush ends when the clock returns
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def stopped_port_clock(dut):
    bench = await started(dut, SEED + 40, 40)
    await bench.core_cycles(10)
    bench.port_clock.running = False
    await Timer(PORT_PERIODS_PS[40], unit="ps")
    start = await bench.core_reset(3)
    await bench.core_cycles(200)
    assert int(dut.core_pending.value), "flush ended without the port side"
    assert not int(dut.core_zero.value) and not int(dut.core_run.value)
    bench.port_clock.running = True
    await bench.wait_running("stopped port clock")
    bench.check_flush(start, "stopped port clock")
    bench.core_clock.running = False
    bench.port_clock.running = False
    await Timer(CORE_PERIOD_PS * 4, unit="ps")


# A port clock that first starts after rst_n has risen, with its port reset over its first edges
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def late_port_clock(dut):
    for port_mhz in (40, 160):
        bench = Bench(dut, SEED + 50 + port_mhz, port_mhz)
        await power_on_quiet(dut, bench, port_running=False)
        await bench.power_on(3)
        await bench.core_cycles(50)
        assert int(dut.core_pending.value) and not int(dut.core_run.value)
        bench.port_clock.running = True
        await bench.release_port_reset(POWER_ON_PORT_RESET)
        await bench.wait_running(f"{port_mhz} MHz, late port clock")
        bench.core_clock.running = False
        bench.port_clock.running = False
        await Timer(CORE_PERIOD_PS * 4, unit="ps")


def power_on_state(dut, rng):
    """Draws every crossing flop again, as a power-on would, for cases after the first. The
    checker forgets the events before it and takes the next edge of each side as its first."""
    checker = dut.u_checker
    checker.core_started.value = 0
    checker.port_started.value = 0
    checker.port_moved.value = 1
    for name in ("port_change_time", "core_zero_time", "reset_edge_time", "port_zero_time",
                 "reset_time"):
        getattr(checker, name).value = -1.0
    dut.core_copy.value = rng.getrandbits(len(dut.core_copy))
    dut.port_copy.value = rng.getrandbits(len(dut.port_copy))
    for copy in range(COPIES):
        for name in ("u_starting_sync", "u_request_sync", "u_grant_sync", "u_done_sync"):
            sync = getattr(dut.g_copy[copy], name)
            for stage in (sync.first_stage, sync.sync_out):
                stage.value = rng.getrandbits(len(stage))


# R three Gray steps ahead of G at power-on, with D one step behind R, the state in which the
# Murphi model finds that a port side ignoring S runs: after a long reset R steps off D onto G and
# on, and the port side must not take the one cycle of R = G for the end of the flush. The port at
# 320 MHz lies beyond the port clock range. Within the range the second view of G = D = R alone
# covers the case, and at four port cycles per core cycle only the S hold does.
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def request_through_grant(dut):
    for port_mhz in (320, 160, 80):
        for reset_cycles in (6, 10, 16):
            bench = Bench(dut, SEED + 90 + port_mhz + reset_cycles, port_mhz)
            dut.rst_n.value = 0
            dut.port_rst_n.value = 0
            await Timer(1, unit="ns")
            power_on_state(dut, bench.rng)
            # S set, R = 00, G = 01, and D = 10 with its first zero done
            set_copies(dut.core_copy, 0b1000100, 7)
            set_copies(dut.port_copy, 0b1010, 4)
            for copy in range(COPIES):
                stages = dut.g_copy[copy]
                for sync, value in (("u_starting_sync", 1), ("u_request_sync", 0b00),
                                    ("u_grant_sync", 0b01), ("u_done_sync", 0b10)):
                    getattr(stages, sync).first_stage.value = value
                    getattr(stages, sync).sync_out.value = value
            await Timer(1, unit="ns")
            await bench.start()
            await bench.power_on(reset_cycles)
            await bench.wait_running(f"{port_mhz} MHz, {reset_cycles}-cycle reset, R through G")
            bench.core_clock.running = False
            bench.port_clock.running = False
            await Timer(CORE_PERIOD_PS * 4, unit="ps")


def set_copies(handle, value, width):
    handle.value = sum(value << (copy * width) for copy in range(COPIES))


# Random resets of both sides at random times and port clocks, with the checker watching
@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def random_resets(dut):
    rng = random.Random(SEED + 60)
    for port_mhz in (40, 80, 160):
        bench = Bench(dut, rng.randrange(1 << 30), port_mhz)
        await power_on_quiet(dut, bench)
        await bench.power_on(3)
        await bench.wait_running(f"{port_mhz} MHz random, power-on")
        for round_index in range(25):
            choice = bench.rng.random()
            if choice < 0.5:
                await bench.core_reset(bench.rng.choice((1, 1, 2, 3, 6)))
            elif choice < 0.7:
                cocotb.start_soon(bench.port_reset(bench.rng.randrange(1, 8)))
                await bench.core_reset(bench.rng.randrange(1, 4))
            elif choice < 0.85:
                await bench.port_reset(bench.rng.randrange(1, 8))
            else:
                # A reset that meets the previous flush anywhere in its steps
                await bench.core_reset(1)
                await bench.core_cycles(bench.rng.randrange(0, 12))
                await bench.core_reset(1)
            if bench.rng.random() < 0.5:
                await bench.wait_running(f"{port_mhz} MHz random, round {round_index}")
            await bench.core_cycles(bench.rng.randrange(0, 15))
        await bench.wait_running(f"{port_mhz} MHz random, end")
        bench.core_clock.running = False
        bench.port_clock.running = False
        await Timer(CORE_PERIOD_PS * 4, unit="ps")


# Single upsets
# One copy of S, R, G or D, or one synchronizer flop of one copy, flipped for one cycle. In a
# run nothing changes at the outputs, and in a flush the flush still ends in order.
def upset_handles(dut, rng):
    copy = rng.randrange(COPIES)
    choice = rng.randrange(6)
    if choice == 0:
        # S, R or G of one core copy: bits 6 to 2 of the copy's state
        bit = rng.randrange(2, 7)
        return dut.core_copy, 1 << (copy * 7 + bit), f"core copy {copy} bit {bit}"
    if choice == 1:
        bit = rng.randrange(2, 4)
        return dut.port_copy, 1 << (copy * 4 + bit), f"port copy {copy} bit {bit}"
    name = ("u_starting_sync", "u_request_sync", "u_grant_sync", "u_done_sync")[choice - 2]
    sync = getattr(dut.g_copy[copy], name)
    stage = sync.first_stage if rng.random() < 0.5 else sync.sync_out
    return stage, 1 << rng.randrange(len(stage)), f"{name} of copy {copy}"


async def flip(dut, rng):
    handle, mask, label = upset_handles(dut, rng)
    handle.value = int(handle.value) ^ mask
    return label


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def upsets_in_run(dut):
    for port_mhz in (40, 80, 160):
        bench = await started(dut, SEED + 70 + port_mhz, port_mhz)
        for _ in range(40):
            await bench.core_cycles(bench.rng.randrange(4, 12))
            await Timer(bench.rng.randrange(1, CORE_PERIOD_PS), unit="ps")
            label = await flip(dut, bench.rng)
            start = get_sim_time(unit="ps")
            await bench.core_cycles(12)
            await bench.port_cycles(12)
            core = bench.watch.core_since(start)
            port = bench.watch.port_since(start)
            assert all(row[3] and not row[2] and not row[4] for row in core), \
                f"{port_mhz} MHz: {label} reached the core side's outputs"
            assert all(row[3] and not row[2] for row in port), \
                f"{port_mhz} MHz: {label} reached the port side's outputs"
        bench.core_clock.running = False
        bench.port_clock.running = False
        await Timer(CORE_PERIOD_PS * 4, unit="ps")


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def upsets_in_flush(dut):
    for port_mhz in (40, 80, 160):
        bench = await started(dut, SEED + 80 + port_mhz, port_mhz)
        for round_index in range(20):
            await bench.core_cycles(bench.rng.randrange(5, 10))
            start = await bench.core_reset(bench.rng.choice((1, 3)))
            # One upset at a random point of the flush
            await Timer(bench.rng.randrange(1, 16 * PORT_PERIODS_PS[port_mhz]), unit="ps")
            await flip(dut, bench.rng)
            await bench.wait_running(f"{port_mhz} MHz, upset in flush {round_index}")
            bench.check_flush(start, f"{port_mhz} MHz, upset in flush {round_index}")
        bench.core_clock.running = False
        bench.port_clock.running = False
        await Timer(CORE_PERIOD_PS * 4, unit="ps")


RTL = ["lib/um_sync.sv", "lib/um_port_flush.sv"]
CHECKER = ["dv/checkers/um_port_flush_checker.sv"]
DEFINES = {"UM_SYNC_RANDOM_DELAY": 1}
CLEAN_CASES = [
    "core_reset_lengths",
    "two_core_resets",
    "core_reset_in_release",
    "port_reset_in_flush",
    "stopped_port_clock",
    "late_port_clock",
    "request_through_grant",
    "random_resets",
]
UPSET_CASES = ["upsets_in_run", "upsets_in_flush"]


def test_port_flush():
    run(name="port_flush", toplevel="um_port_flush", rtl=RTL, sources=CHECKER, defines=DEFINES,
        testcase=CLEAN_CASES, shared=True)


def test_port_flush_upsets():
    run(name="port_flush", toplevel="um_port_flush", rtl=RTL, sources=CHECKER, defines=DEFINES,
        testcase=UPSET_CASES, shared=True, plusargs=["+um_port_flush_upsets"])
