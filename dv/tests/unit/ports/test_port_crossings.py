"""Port crossings unit: all eight ports at their own clocks, traffic both ways and a core reset."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from cocotb_run import run

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "lib"))
from secded_model import Secded  # noqa: E402

SEED = 2624
WATCHDOG_US = 400
PORTS = 4
CORE_PERIOD_PS = 12500
# Every port at a clock of its own, from 40 to 160 MHz, no two alike
INPUT_PERIODS_PS = [25000, 16000, 10000, 6250]
OUTPUT_PERIODS_PS = [6500, 9000, 14000, 20000]

BEAT_BITS = 256
KEEP_BITS = 32
FULL_KEEP = (1 << KEEP_BITS) - 1
PARITY_GROUP_BITS = 16
PARITY_BITS = BEAT_BITS // PARITY_GROUP_BITS

# coded_row_t from bit 0: data check bits, data, metadata check bits, metadata
GROUPS = 4
GROUP_BITS = 64
CHECK_BITS = 8
ROW_DATA = GROUPS * CHECK_BITS
ROW_META_CHECK = ROW_DATA + GROUPS * GROUP_BITS
ROW_META = ROW_META_CHECK + 4
ROW_BITS = ROW_META + 4
META_COLUMNS = [0x7, 0xB, 0xD, 0xE]
BANKS = 2
BANK_FREE_BITS = 3

SECDED = Secded()


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def beat_parity(data):
    parity = 0
    for group in range(PARITY_BITS):
        parity |= (bin(field(data, group, PARITY_GROUP_BITS)).count("1") & 1) << group
    return parity


def messages(rng, count):
    """Beats (data, keep, last) of `count` messages of 1 to 5 beats, the last beat with a run of
    whole dwords."""
    beats = []
    for _ in range(count):
        length = rng.randint(1, 5)
        for beat in range(length):
            last = beat == length - 1
            dwords = rng.randint(1, 8) if last else 8
            keep = FULL_KEEP if dwords == 8 else (1 << (4 * dwords)) - 1
            beats.append((rng.getrandbits(BEAT_BITS), keep, last))
    return beats


def coded_row(data, keep, last):
    dwords = bin(keep).count("1") // 4 % 8
    check = 0
    for group in range(GROUPS):
        check |= SECDED.encode(field(data, group, GROUP_BITS)) << (group * CHECK_BITS)
    meta = int(last) << 3 | dwords
    meta_check = 0
    for bit in range(4):
        if (meta >> bit) & 1:
            meta_check ^= META_COLUMNS[bit]
    return meta << ROW_META | meta_check << ROW_META_CHECK | data << ROW_DATA | check


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.rst_n = 0
        self.port_resets = True
        # Per port: beats still to send or land, and beats the far side must see in order
        self.to_send = [[] for _ in range(PORTS)]
        self.ingress_expected = [[] for _ in range(PORTS)]
        self.ingress_seen = [[] for _ in range(PORTS)]
        self.to_land = [[] for _ in range(PORTS)]
        self.egress_expected = [[] for _ in range(PORTS)]
        self.egress_seen = [[] for _ in range(PORTS)]
        # Rows landed since the last flush, which sets both sides back to bank 0
        self.landed = [0] * PORTS
        self.faults = 0
        self.drops = 0
        self.stops = 0

    def handle(self, name):
        return getattr(self.dut, name)

    # Sources on the input ports
    async def source(self, port):
        prefix = f"s_axis{port}_"
        clk = self.handle(prefix + "clk")
        rst_n = self.handle(prefix + "rst_n")
        tvalid = self.handle(prefix + "tvalid")
        tready = self.handle(prefix + "tready")
        rng = random.Random(self.rng.random())
        while True:
            await FallingEdge(clk)
            rst_n.value = 0 if self.port_resets else 1
            queue = self.to_send[port]
            offer = bool(queue) and not self.port_resets and rng.random() < 0.8
            tvalid.value = int(offer)
            if offer:
                data, keep, last = queue[0]
                self.handle(prefix + "tdata").value = data
                self.handle(prefix + "tkeep").value = keep
                self.handle(prefix + "tlast").value = int(last)
            await Timer(1, unit="ps")
            if offer and int(tready.value):
                self.ingress_expected[port].append(queue.pop(0))

    # Sinks on the output ports
    async def sink(self, port):
        prefix = f"m_axis{port}_"
        clk = self.handle(prefix + "clk")
        rst_n = self.handle(prefix + "rst_n")
        tready = self.handle(prefix + "tready")
        rng = random.Random(self.rng.random())
        while True:
            await FallingEdge(clk)
            rst_n.value = 0 if self.port_resets else 1
            ready = int(rng.random() < 0.7)
            tready.value = ready
            await Timer(1, unit="ps")
            if ready and int(self.handle(prefix + "tvalid").value):
                assert not int(self.handle(prefix + "tuser").value), f"TUSER beat on m_axis{port}"
                self.egress_seen[port].append((int(self.handle(prefix + "tdata").value),
                                               int(self.handle(prefix + "tkeep").value),
                                               bool(int(self.handle(prefix + "tlast").value))))

    # Core side: the packer's ready per port, and rows landed in order into the banks
    async def core(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            dut.rst_n.value = self.rst_n
            ready = self.rng.getrandbits(PORTS)
            dut.ingress_tready.value = ready
            write, rows = self.land()
            dut.egress_bank_write.value = write
            dut.egress_bank_row.value = rows
            await Timer(1, unit="ps")
            if not self.rst_n:
                continue
            valid = int(dut.ingress_tvalid.value)
            self.faults += bin(int(dut.ingress_fault.value)).count("1")
            self.drops += bin(int(dut.egress_drop.value)).count("1")
            self.stops += bin(int(dut.egress_stopped.value)).count("1")
            for port in range(PORTS):
                if (valid >> port) & 1 and (ready >> port) & 1:
                    data = field(int(dut.ingress_tdata.value), port, BEAT_BITS)
                    parity = field(int(dut.ingress_parity.value), port, PARITY_BITS)
                    assert parity == beat_parity(data), f"s_axis{port} beat parity wrong"
                    self.ingress_seen[port].append(
                        (data, field(int(dut.ingress_tkeep.value), port, KEEP_BITS),
                         bool((int(dut.ingress_tlast.value) >> port) & 1)))

    def land(self):
        """Bank writes and rows of this core cycle. Row r of a port goes to bank r mod 2, and a
        bank takes a row only while the core side runs and the bank has room."""
        dut = self.dut
        write = 0
        rows = 0
        if not self.rst_n:
            return write, rows
        run = int(dut.egress_run.value)
        free = int(dut.egress_bank_free.value)
        for port in range(PORTS):
            queue = self.to_land[port]
            if not (run >> port) & 1:
                continue
            for bank in range(BANKS):
                room = field(free, port * BANKS + bank, BANK_FREE_BITS)
                if queue and self.landed[port] % 2 == bank and room and self.rng.random() < 0.8:
                    beat = queue.pop(0)
                    self.egress_expected[port].append(beat)
                    self.landed[port] += 1
                    write |= 1 << (port * BANKS + bank)
                    rows |= coded_row(*beat) << ((port * BANKS + bank) * ROW_BITS)
        return write, rows

    async def start(self):
        dut = self.dut
        dut.session.value = 1
        dut.rst_n.value = 0
        dut.ingress_tready.value = 0
        dut.egress_bank_write.value = 0
        dut.egress_bank_row.value = 0
        for port in range(PORTS):
            for name in ("rst_n", "tvalid", "tdata", "tkeep", "tlast"):
                self.handle(f"s_axis{port}_{name}").value = 0
            self.handle(f"m_axis{port}_rst_n").value = 0
            self.handle(f"m_axis{port}_tready").value = 0
        Clock(dut.clk, CORE_PERIOD_PS, unit="ps").start()
        for port in range(PORTS):
            Clock(self.handle(f"s_axis{port}_clk"), INPUT_PERIODS_PS[port], unit="ps").start()
            Clock(self.handle(f"m_axis{port}_clk"), OUTPUT_PERIODS_PS[port], unit="ps").start()
            cocotb.start_soon(self.source(port))
            cocotb.start_soon(self.sink(port))
        cocotb.start_soon(self.core())

        # Power-on: rst_n low for five core cycles, and every port reset held from its clock's
        # first edge until well past the reset edge
        for _ in range(5):
            await RisingEdge(dut.clk)
        self.rst_n = 1
        for _ in range(4):
            await RisingEdge(dut.clk)
        self.port_resets = False

    async def wait_idle(self, limit=400):
        """Core cycles until no flush is pending on any port."""
        dut = self.dut
        for _ in range(limit):
            await RisingEdge(dut.clk)
            if self.rst_n and not int(dut.ingress_pending.value) and not int(
                    dut.egress_pending.value):
                return
        raise AssertionError("a flush did not finish")

    async def traffic(self, count):
        for port in range(PORTS):
            self.to_send[port] += messages(self.rng, count)
            self.to_land[port] += messages(self.rng, count)
        dut = self.dut
        for _ in range(4000):
            await RisingEdge(dut.clk)
            ingress_done = all(len(self.ingress_seen[port]) == len(self.ingress_expected[port])
                               and not self.to_send[port] for port in range(PORTS))
            egress_done = all(len(self.egress_seen[port]) == len(self.egress_expected[port])
                              and not self.to_land[port] for port in range(PORTS))
            if ingress_done and egress_done:
                break
        for port in range(PORTS):
            assert not self.to_send[port], f"s_axis{port} did not take every beat"
            assert self.ingress_seen[port] == self.ingress_expected[port], \
                f"s_axis{port} stream differs at the core side"
            assert not self.to_land[port], f"m_axis{port} banks did not take every row"
            assert self.egress_seen[port] == self.egress_expected[port], \
                f"m_axis{port} stream differs at the port"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def eight_clocks_and_core_reset(dut):
    bench = Bench(dut, SEED)
    await bench.start()
    await bench.wait_idle()
    await bench.traffic(6)

    # Core reset with every port idle: each flush must be seen and done, and nothing is lost
    bench.rst_n = 0
    bench.landed = [0] * PORTS
    for _ in range(3):
        await RisingEdge(dut.clk)
    bench.rst_n = 1
    await Timer(1, unit="ps")
    assert int(dut.ingress_pending.value) == 0xF and int(dut.egress_pending.value) == 0xF, \
        "a port shows no flush after the core reset"
    await bench.wait_idle()
    await bench.traffic(6)

    assert bench.faults == 0, "control parity fault"
    assert bench.drops == 0, "drop counted with no port reset"
    assert bench.stops == 0, "a port stopped with no upset"
    for port in range(PORTS):
        assert len(bench.ingress_seen[port]) > 6 and len(bench.egress_seen[port]) > 6
    dut._log.info("beats in %s, beats out %s",
                  [len(beats) for beats in bench.ingress_seen],
                  [len(beats) for beats in bench.egress_seen])


RTL = ["ports/um_port_crossings.f"]
SOURCES = ["dv/checkers/um_reset_seen.sv", "dv/checkers/um_async_fifo_checker.sv",
           "dv/checkers/um_port_flush_checker.sv", "dv/checkers/um_ingress_crossing_checker.sv",
           "dv/checkers/um_egress_crossing_checker.sv",
           "dv/tests/unit/ports/um_port_crossings_tb.sv"]
DEFINES = {"UM_SYNC_RANDOM_DELAY": 1}


def test_port_crossings():
    run(name="port_crossings", toplevel="um_port_crossings_tb", filelists=RTL, sources=SOURCES,
        defines=DEFINES)
