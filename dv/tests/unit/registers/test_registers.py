"""Register block through cocotbext-apb, checked every cycle against the register model."""

import logging
import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.apb import Apb4Bus, ApbMaster

from cocotb_run import rtl_root, run
from reg_model import (
    CONFIG,
    COUNTER_EVENTS,
    COUNTER_NAMES,
    EVENTS,
    IRQ_NAMES,
    LANE_BLOCK_ERRORS,
    LANE_CORRECTED,
    LANE_UNCORRECTABLE,
    LINK_CHECK,
    LINK_DISABLED,
    LINK_EXCHANGE,
    LINK_FAILED,
    LINK_LOCK,
    LINK_RETRAIN,
    LINK_UP,
    MASK32,
    RECEIVE_DISCARDED,
    REGISTERS,
    STATUS,
    RegisterModel,
    all_counter_addresses,
    counter_address,
    mapped,
)

WATCHDOG_US = 2000
IRQ_STATUS = 0x014
IRQ_ENABLE = 0x018
CTRL = 0x008


class Harness:
    """Drives status and events on the falling edge and compares every output with the model.

    The block registers status and events on entry, so the model takes each cycle's inputs one
    cycle later. Events queued with on_access are driven in the setup cycle of a transfer to that
    address, so they reach the counters in its first access cycle.
    """

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.model = RegisterModel()
        self.rng = random.Random(seed)
        self.status = 0
        self.events_now = []
        self.events_on_access = {}
        self.entered = (0, 0)
        self.random_events = 0.0
        self.rst_n = 0
        self.ports_open = 1
        self.cycles = 0
        self.checked_reads = 0
        self.transfers = 0
        self.back_to_back = 0
        self.first_cycle_decodes = 0
        self.pulses = {"link_restart": 0, "retrain_request": 0}
        self.errors = []
        cocotb.start_soon(self.loop())

    def on_access(self, address, events):
        self.events_on_access[address & 0xFFC] = events

    def random_event_word(self):
        word = 0
        for name, width in EVENTS.widths.items():
            if self.rng.random() < self.random_events:
                word |= self.rng.randrange(1, 1 << width) << EVENTS.offsets[name]
        return word

    async def loop(self):
        dut = self.dut
        was_ready = 0
        was_reset = True
        while True:
            await FallingEdge(dut.clk)
            self.cycles += 1
            dut.rst_n.value = self.rst_n
            dut.ports_open.value = self.ports_open
            selected = int(dut.apb_psel.value)
            access = self.rst_n and self.ports_open and selected and int(dut.apb_penable.value)
            address = int(dut.apb_paddr.value)
            writing = access and int(dut.apb_pwrite.value)
            expected, decode = (0, 0, 0), False
            entered_events, entered_status = self.entered
            if self.rst_n:
                expected, decode = self.model.respond(access, address, writing, entered_status)
            if was_ready and selected and not int(dut.apb_penable.value):
                self.back_to_back += 1
            was_ready = expected[0]
            events = self.events_now.pop(0) if self.events_now else 0
            if decode and was_reset:
                self.first_cycle_decodes += 1
            was_reset = not self.rst_n
            setup = self.rst_n and selected and not int(dut.apb_penable.value)
            if setup and (address & 0xFFC) in self.events_on_access:
                events |= self.events_on_access.pop(address & 0xFFC)
            if self.random_events:
                events |= self.random_event_word()
            status = self.status
            dut.events.value = events
            dut.status.value = status

            await ReadOnly()
            self.check(expected)
            if not self.rst_n:
                self.model.reset()
                self.entered = (0, 0)
                continue
            write = None
            if decode:
                self.transfers += 1
                if writing:
                    write = (address, int(dut.apb_pwdata.value), int(dut.apb_pstrb.value))
            self.model.cycle(write, entered_events, entered_status)
            self.entered = (events, status)

    def expect(self, condition, message):
        if not condition:
            self.errors.append(f"cycle {self.cycles}: {message}")

    def check(self, expected):
        dut = self.dut
        ready = int(dut.apb_pready.value)
        if not self.rst_n:
            self.expect(ready == 0, "pready high in reset")
            self.expect(int(dut.irq.value) == 0, "irq high in reset")
            return
        expected_ready, expected_error, expected_data = expected
        self.expect(ready == expected_ready, f"pready {ready}, expected {expected_ready}")
        self.expect(int(dut.apb_pslverr.value) == expected_error, f"pslverr, expected {expected_error}")
        got = int(dut.apb_prdata.value)
        self.expect(got == expected_data, f"prdata 0x{got:08x}, expected 0x{expected_data:08x}")
        if ready and not int(dut.apb_pwrite.value):
            self.checked_reads += 1
        self.expect(int(dut.irq.value) == self.model.irq(), "irq level")
        self.expect(int(dut.link_restart.value) == self.model.restart, "link_restart pulse")
        self.expect(int(dut.retrain_request.value) == self.model.retrain, "retrain_request pulse")
        self.pulses["link_restart"] += int(dut.link_restart.value)
        self.pulses["retrain_request"] += int(dut.retrain_request.value)
        got_config = CONFIG.unpack(int(dut.config_regs.value))
        self.expect(got_config == self.model.config(), f"config {got_config}")

    def done(self):
        assert not self.errors, "\n".join(self.errors[:20])


async def start(dut, seed=1):
    dut.rst_n.value = 0
    dut.ports_open.value = 1
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_paddr.value = 0
    dut.apb_pwdata.value = 0
    dut.apb_pstrb.value = 0
    dut.apb_pprot.value = 0
    dut.status.value = 0
    dut.events.value = 0
    Clock(dut.clk, 10, unit="ns").start()
    harness = Harness(dut, seed)
    apb = ApbMaster(Apb4Bus.from_prefix(dut, "apb"), dut.clk)
    apb.log.setLevel(logging.WARNING)
    for _ in range(4):
        await RisingEdge(dut.clk)
    harness.rst_n = 1
    await FallingEdge(dut.clk)
    return harness, apb


async def read(apb, address, error=False):
    value = await apb.read(address, error_expected=error)
    return value if isinstance(value, int) else int.from_bytes(value, "little")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_values_and_access(dut):
    """Every register's reset value and access type."""
    harness, apb = await start(dut)
    for address, (name, access, reset, writable) in REGISTERS.items():
        assert await read(apb, address) == reset, name
    for address in all_counter_addresses():
        assert await read(apb, address) == 0
    assert CONFIG.unpack(int(dut.config_regs.value)) == harness.model.config()

    for address, (name, access, reset, writable) in REGISTERS.items():
        if name == "CTRL":
            continue
        await apb.write(address, MASK32)
        value = await read(apb, address)
        if access == "RW":
            assert value == writable, f"{name} 0x{value:08x}"
        elif access == "RO":
            assert value == (reset if name in ("ID", "VERSION") else 0), name
        await apb.write(address, 0)

    # CTRL: enable and lanes are RW, restart and retrain read zero
    await apb.write(CTRL, 0x0000_0050)
    assert await read(apb, CTRL) == 0x50
    config = CONFIG.unpack(int(dut.config_regs.value))
    assert config["link_enable"] == 0 and config["allowed_lanes"] == 0x5
    await apb.write(CTRL, 0xFFFF_FFFF)
    assert await read(apb, CTRL) == 0xF1
    assert harness.pulses == {"link_restart": 1, "retrain_request": 1}

    # Zero timers and limits act as one at the configuration outputs
    for address in (0x020, 0x024, 0x028, 0x02C, 0x030, 0x034):
        await apb.write(address, 0)
    config = CONFIG.unpack(int(dut.config_regs.value))
    for name in ("replay_timeout", "round_trip_x1", "check_pass_count", "degrade_window", "train_timeout"):
        assert config[name] == 1, name
    harness.done()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def byte_strobes(dut):
    """Writes honour pstrb byte by byte; a write with no strobe changes nothing."""
    harness, apb = await start(dut)
    await apb.write(0x020, 0xAABBCCDD, strb=0b0101)
    assert await read(apb, 0x020) == 0x02BB04DD
    await apb.write(0x020, 0x11223344, strb=0b1000)
    assert await read(apb, 0x020) == 0x11BB04DD
    await apb.write(0x028, 0xFFFFFFFF, strb=0b0010)
    assert await read(apb, 0x028) == 0x00100F48
    await apb.write(0x034, 0x00000000, strb=0)
    assert await read(apb, 0x034) == 0x4000
    # CTRL lives in byte 0, so a restart without that strobe does nothing
    await apb.write(CTRL, 0x2, strb=0b1110)
    assert harness.pulses["link_restart"] == 0
    # A counter write with no strobe does not clear it
    harness.events_now = [EVENTS.pack(flit_sent=1)] * 3
    await RisingEdge(dut.clk)
    await apb.write(counter_address(0), 0, strb=0)
    assert await read(apb, counter_address(0)) == 3
    await apb.write(counter_address(0), 0, strb=0b0100)
    assert await read(apb, counter_address(0)) == 0
    harness.done()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def unmapped_addresses(dut):
    """Unmapped addresses read zero, change nothing and set pslverr; bits 1:0 are ignored."""
    harness, apb = await start(dut)
    for address in (0x03C, 0x0C4, 0x0C8, 0x100, 0x7FC, 0xFFC):
        assert await read(apb, address, error=True) == 0
        await apb.write(address, MASK32, error_expected=True)
    for address, (name, _, reset, _) in REGISTERS.items():
        assert await read(apb, address) == reset, name
    assert await read(apb, 0x001) == 0x554D4C4C
    assert await read(apb, 0x0AF) == 0
    assert await read(apb, 0x0BF) == 0
    await apb.write(0x032, 0x1234)
    assert await read(apb, 0x030) == 0x1234
    harness.done()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def counters_count_their_events(dut):
    """Every counter counts its own event, LANE_CORRECTED by bytes and RETRY_DISCARDED by flits."""
    harness, apb = await start(dut)
    for index, name in enumerate(COUNTER_EVENTS):
        amount = 5 if name != "retry_discarded" else 100
        harness.events_now = [EVENTS.pack(**{name: amount if name == "retry_discarded" else 1})] * (
            amount if name != "retry_discarded" else 3
        )
        for _ in range(8):
            await RisingEdge(dut.clk)
        expected = 5 if name != "retry_discarded" else 300
        assert await read(apb, counter_address(index)) == expected, COUNTER_NAMES[index]
    harness.events_now = [EVENTS.pack(lane_corrected=0b11_10_01_00, lane_block_error=0b1010)] * 4
    for _ in range(6):
        await RisingEdge(dut.clk)
    for lane in range(4):
        assert await read(apb, LANE_CORRECTED + 4 * lane) == 4 * lane
        assert await read(apb, LANE_BLOCK_ERRORS + 4 * lane) == 4 * (lane & 1)
    # Any write clears
    await apb.write(LANE_CORRECTED + 12, 0xFFFFFFFF)
    assert await read(apb, LANE_CORRECTED + 12) == 0
    harness.done()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def lane_uncorrectable_counts(dut):
    """LANE_UNCORRECTABLE0-3 at 0x0B0 + 4n: one per flagged lane, clear, meet rules, saturation."""
    harness, apb = await start(dut)
    lanes = [0b0100] * 3 + [0b1011] * 2 + [0b0000, 0b1111]
    harness.events_now = [EVENTS.pack(lane_uncorrectable=mask) for mask in lanes]
    for _ in range(len(lanes) + 2):
        await RisingEdge(dut.clk)
    for lane in range(4):
        expected = sum(mask >> lane & 1 for mask in lanes)
        assert await read(apb, LANE_UNCORRECTABLE + 4 * lane) == expected, f"lane {lane}"
    for address in all_counter_addresses():
        if not LANE_UNCORRECTABLE <= address < LANE_UNCORRECTABLE + 16:
            assert await read(apb, address) == 0, f"0x{address:03x} moved"

    # The counter table keeps its place: SESSION_ENDS stays at 0x0AC
    harness.events_now = [EVENTS.pack(session_end=1)]
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    assert await read(apb, 0x0AC) == 1
    assert await read(apb, LANE_UNCORRECTABLE) == 3

    # A write clears one lane only
    await apb.write(LANE_UNCORRECTABLE + 8, 0x1, strb=0b0001)
    assert await read(apb, LANE_UNCORRECTABLE + 8) == 0
    assert await read(apb, LANE_UNCORRECTABLE + 12) == 3

    # Read and clear in the increment cycle
    address = LANE_UNCORRECTABLE + 4
    harness.on_access(address, EVENTS.pack(lane_uncorrectable=0b0010))
    assert await read(apb, address) == 3
    assert await read(apb, address) == 4
    harness.on_access(address, EVENTS.pack(lane_uncorrectable=0b0010))
    await apb.write(address, 0)
    assert await read(apb, address) == 1

    # Saturation
    address = LANE_UNCORRECTABLE + 12
    index = all_counter_addresses().index(address)
    await FallingEdge(dut.clk)
    dut.u_registers.g_counter[index].u_counter.value.value = 0xFFFFFFFE
    harness.model.counters[address] = 0xFFFFFFFE
    harness.events_now = [EVENTS.pack(lane_uncorrectable=0b1000)] * 4
    for _ in range(6):
        await RisingEdge(dut.clk)
    assert await read(apb, address) == MASK32
    harness.done()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def receive_discarded_counts(dut):
    """RECEIVE_DISCARDED at 0x0C0: counts by flits, clears on any write, meet rules, saturation."""
    harness, apb = await start(dut)
    amounts = [1, 3, 0, 4, 2, 7]
    harness.events_now = [EVENTS.pack(receive_discarded=amount) for amount in amounts]
    for _ in range(len(amounts) + 2):
        await RisingEdge(dut.clk)
    assert await read(apb, RECEIVE_DISCARDED) == sum(amounts)
    for address in all_counter_addresses():
        if address != RECEIVE_DISCARDED:
            assert await read(apb, address) == 0, f"0x{address:03x} counted a discarded flit"

    # The neighbours keep their places
    harness.events_now = [EVENTS.pack(lane_uncorrectable=0b1000, retry_discarded=2)]
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    assert await read(apb, LANE_UNCORRECTABLE + 12) == 1
    assert await read(apb, counter_address(16)) == 2
    assert await read(apb, RECEIVE_DISCARDED) == sum(amounts)

    # Any write with a strobe clears it, and one without does not
    await apb.write(RECEIVE_DISCARDED, 0, strb=0)
    assert await read(apb, RECEIVE_DISCARDED) == sum(amounts)
    await apb.write(RECEIVE_DISCARDED, 0x5, strb=0b1000)
    assert await read(apb, RECEIVE_DISCARDED) == 0

    # Read and clear in the increment cycle
    harness.on_access(RECEIVE_DISCARDED, EVENTS.pack(receive_discarded=3))
    assert await read(apb, RECEIVE_DISCARDED) == 0
    assert await read(apb, RECEIVE_DISCARDED) == 3
    harness.on_access(RECEIVE_DISCARDED, EVENTS.pack(receive_discarded=2))
    await apb.write(RECEIVE_DISCARDED, 0)
    assert await read(apb, RECEIVE_DISCARDED) == 2

    # Saturation
    index = all_counter_addresses().index(RECEIVE_DISCARDED)
    await FallingEdge(dut.clk)
    dut.u_registers.g_counter[index].u_counter.value.value = 0xFFFFFFFB
    harness.model.counters[RECEIVE_DISCARDED] = 0xFFFFFFFB
    harness.events_now = [EVENTS.pack(receive_discarded=4)] * 3
    for _ in range(6):
        await RisingEdge(dut.clk)
    assert await read(apb, RECEIVE_DISCARDED) == MASK32
    harness.done()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def counter_saturation(dut):
    """Counters stop at all ones; the counter value is preloaded near the top."""
    harness, apb = await start(dut)
    cases = [(counter_address(16), "retry_discarded", 127, 0xFFFFFF00), (counter_address(0), "flit_sent", 1, 0xFFFFFFFD)]
    for address, name, amount, preload in cases:
        index = all_counter_addresses().index(address)
        await FallingEdge(dut.clk)
        dut.u_registers.g_counter[index].u_counter.value.value = preload
        harness.model.counters[address] = preload
        harness.events_now = [EVENTS.pack(**{name: amount})] * 5
        for _ in range(8):
            await RisingEdge(dut.clk)
        assert await read(apb, address) == MASK32, name
    harness.done()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def meet_rules(dut):
    """Read and clear in the increment cycle, and W1C in the cycle a cause sets."""
    harness, apb = await start(dut)
    address = counter_address(1)
    harness.events_now = [EVENTS.pack(flit_received=1)] * 7
    for _ in range(9):
        await RisingEdge(dut.clk)

    # Read in the increment cycle returns the value before it, and keeps the increment
    harness.on_access(address, EVENTS.pack(flit_received=1))
    assert await read(apb, address) == 7
    assert await read(apb, address) == 8

    # Clear in the increment cycle leaves the increment
    harness.on_access(address, EVENTS.pack(flit_received=1))
    await apb.write(address, 0)
    assert await read(apb, address) == 1
    harness.on_access(LANE_CORRECTED + 8, EVENTS.pack(lane_corrected=0b00_11_00_00))
    await apb.write(LANE_CORRECTED + 8, 0)
    assert await read(apb, LANE_CORRECTED + 8) == 3

    # W1C in the cycle its cause sets: the cause stays set
    harness.events_now = [EVENTS.pack(protocol_error=1)]
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    assert await read(apb, IRQ_STATUS) == 1 << 9
    harness.on_access(IRQ_STATUS, EVENTS.pack(protocol_error=1))
    await apb.write(IRQ_STATUS, 1 << 9)
    assert await read(apb, IRQ_STATUS) == 1 << 9
    await apb.write(IRQ_STATUS, 1 << 9)
    assert await read(apb, IRQ_STATUS) == 0
    harness.done()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def interrupt_causes(dut):
    """Each cause from its event or state change, IRQ_ENABLE gating and the level irq."""
    harness, apb = await start(dut)

    def status(state):
        harness.status = STATUS.pack(state=state)

    async def cycles(count):
        # apb.write returns in its second access cycle, after the write has landed
        for _ in range(count):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)

    async def expect(bits):
        assert await read(apb, IRQ_STATUS) == bits, f"0x{bits:03x}"
        await apb.write(IRQ_STATUS, 0x7FF)
        assert await read(apb, IRQ_STATUS) == 0

    status(LINK_UP)
    await cycles(3)
    await expect(1 << 0)
    status(LINK_RETRAIN)
    harness.events_now = [EVENTS.pack(retrain=1)]
    await cycles(3)
    await expect(1 << 1 | 1 << 2)
    harness.events_now = [EVENTS.pack(degrade=1)]
    await cycles(3)
    await expect(1 << 3)
    status(LINK_FAILED)
    await cycles(3)
    await expect(1 << 4)

    # A session end in exchange is a far reset; one in lock is a restart
    status(LINK_LOCK)
    harness.events_now = [EVENTS.pack(session_end=1)]
    await cycles(3)
    await expect(0)
    status(LINK_EXCHANGE)
    harness.events_now = [EVENTS.pack(session_end=1)]
    await cycles(3)
    await expect(1 << 5)

    for name, bit in (
        ("ingress_drop", 6),
        ("ingress_abort", 6),
        ("flit_uncorrectable", 7),
        ("replay_escalation", 8),
        ("protocol_error", 9),
        ("hold_overflow", 10),
    ):
        harness.events_now = [EVENTS.pack(**{name: 1})]
        await cycles(3)
        await expect(1 << bit)

    # irq follows IRQ_STATUS & IRQ_ENABLE
    status(LINK_CHECK)
    harness.events_now = [EVENTS.pack(hold_overflow=1, degrade=1)]
    await cycles(3)
    assert int(dut.irq.value) == 0
    await apb.write(IRQ_ENABLE, 1 << 10)
    await cycles(1)
    assert int(dut.irq.value) == 1
    await apb.write(IRQ_STATUS, 1 << 10)
    await cycles(1)
    assert int(dut.irq.value) == 0
    await apb.write(IRQ_ENABLE, 0x7FF)
    await cycles(1)
    assert int(dut.irq.value) == 1
    assert await read(apb, IRQ_STATUS) == 1 << 3
    assert len(IRQ_NAMES) == 11
    status(LINK_DISABLED)
    await cycles(2)
    harness.done()


async def complete(dut, limit=4):
    """Hold the access phase until pready, return (first-cycle pready, cycles, prdata), end at the next edge."""
    await FallingEdge(dut.clk)
    await ReadOnly()
    first_ready = int(dut.apb_pready.value)
    cycles = 1
    while not int(dut.apb_pready.value) and cycles < limit:
        await FallingEdge(dut.clk)
        await ReadOnly()
        cycles += 1
    data = int(dut.apb_prdata.value)
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_pstrb.value = 0
    return first_ready, cycles, data


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_and_first_cycle(dut):
    """No pready during reset, registers back to reset values, an access in the first cycle after reset."""
    harness, apb = await start(dut)
    await apb.write(0x030, 0x55)
    await apb.write(IRQ_ENABLE, 0x7FF)
    harness.events_now = [EVENTS.pack(nak_sent=1, protocol_error=1)]
    for _ in range(3):
        await FallingEdge(dut.clk)
    assert int(dut.irq.value) == 1

    # Reset with an access held in its access phase: never ready
    await FallingEdge(dut.clk)
    harness.rst_n = 0
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_paddr.value = 0x000
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    for _ in range(4):
        await FallingEdge(dut.clk)
        assert int(dut.apb_pready.value) == 0
        assert int(dut.irq.value) == 0

    # The held access takes its wait state in the first cycle after reset, then completes
    await Timer(1, "ns")
    harness.rst_n = 1
    first_ready, cycles, data = await complete(dut)
    assert (first_ready, cycles, data) == (0, 2, 0x554D4C4C)
    assert harness.first_cycle_decodes == 1
    assert await read(apb, 0x030) == 0x800
    assert await read(apb, IRQ_ENABLE) == 0
    assert await read(apb, counter_address(6)) == 0

    # A write whose setup phase is the last reset cycle and whose access is the first after it
    await FallingEdge(dut.clk)
    harness.rst_n = 0
    await FallingEdge(dut.clk)
    harness.rst_n = 1
    dut.apb_psel.value = 1
    dut.apb_pwrite.value = 1
    dut.apb_paddr.value = 0x034
    dut.apb_pwdata.value = 0x777
    dut.apb_pstrb.value = 0xF
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    first_ready, cycles, _ = await complete(dut)
    assert (first_ready, cycles) == (0, 2)
    assert await read(apb, 0x034) == 0x777
    assert harness.transfers == 8
    harness.done()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def first_access_after_reset(dut):
    """A CTRL.RESTART write in the first cycle after reset, followed at once by a read: one wait state each,
    one pulse, and the read returns CTRL without RESTART."""
    harness, apb = await start(dut)
    await FallingEdge(dut.clk)
    harness.rst_n = 0
    for _ in range(3):
        await FallingEdge(dut.clk)

    # Setup phase in the last reset cycle, access phase in the first cycle after it. The short wait
    # lets the harness drive this falling edge first, so the release lands on the next one.
    await Timer(1, "ns")
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 1
    dut.apb_paddr.value = CTRL
    dut.apb_pwdata.value = 0x0000_00F3
    dut.apb_pstrb.value = 0x1
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    harness.rst_n = 1
    first_ready, cycles, _ = await complete(dut)
    assert (first_ready, cycles) == (0, 2)
    assert harness.first_cycle_decodes == 1

    # Read of CTRL straight after
    dut.apb_psel.value = 1
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    first_ready, cycles, data = await complete(dut)
    assert (first_ready, cycles, data) == (0, 2, 0xF1)
    for _ in range(3):
        await FallingEdge(dut.clk)
    assert harness.pulses == {"link_restart": 1, "retrain_request": 0}
    assert harness.back_to_back == 1
    harness.done()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def closed_ports(dut):
    """An access decoded in the last cycle with the ports open completes after they close. An access
    phase held while they are closed has no pready and is decoded once in the first open cycle."""
    harness, apb = await start(dut)

    # Decoded open, completed closed
    await FallingEdge(dut.clk)
    await Timer(1, "ns")
    dut.apb_psel.value = 1
    dut.apb_pwrite.value = 1
    dut.apb_paddr.value = 0x034
    dut.apb_pwdata.value = 0x123
    dut.apb_pstrb.value = 0xF
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1

    async def close_after_decode():
        await FallingEdge(dut.clk)
        harness.ports_open = 0

    cocotb.start_soon(close_after_decode())
    first_ready, cycles, _ = await complete(dut)
    assert (first_ready, cycles) == (0, 2)
    assert int(dut.ports_open.value) == 0

    # Held closed for three cycles, then open
    await FallingEdge(dut.clk)
    await Timer(1, "ns")
    dut.apb_psel.value = 1
    dut.apb_pwrite.value = 1
    dut.apb_paddr.value = 0x030
    dut.apb_pwdata.value = 0x456
    dut.apb_pstrb.value = 0xF
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.apb_pready.value) == 0
    await RisingEdge(dut.clk)
    harness.ports_open = 1
    first_ready, cycles, _ = await complete(dut)
    assert (first_ready, cycles) == (0, 2)
    assert harness.transfers == 2
    assert await read(apb, 0x034) == 0x123
    assert await read(apb, 0x030) == 0x456
    harness.done()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def back_to_back(dut):
    """Transfers queued without idle cycles: every write, W1C, W1P and counter clear acts exactly once."""
    harness, apb = await start(dut)
    harness.events_now = [EVENTS.pack(flit_sent=1, hold_overflow=1)] + [EVENTS.pack(flit_sent=1)] * 4
    for _ in range(8):
        await RisingEdge(dut.clk)

    # Each read follows the write before it with no idle cycle
    apb.write_nowait(0x030, 0x1234)
    apb.read_nowait(0x030)
    apb.write_nowait(CTRL, 0x0000_00F7, strb=0x1)
    apb.read_nowait(CTRL)
    apb.write_nowait(CTRL, 0x0000_00F5, strb=0x1)
    apb.read_nowait(counter_address(0))
    apb.write_nowait(counter_address(0), 0)
    apb.read_nowait(counter_address(0))
    apb.read_nowait(IRQ_STATUS)
    apb.write_nowait(IRQ_STATUS, 1 << 10)
    apb.read_nowait(IRQ_STATUS)
    apb.write_nowait(0x03C, MASK32, error_expected=True)
    apb.read_nowait(0x03C, error_expected=True)
    apb.read_nowait(0x000)
    await apb.wait()
    for _ in range(3):
        await FallingEdge(dut.clk)
    reads = [int.from_bytes(data, "little") for data, _ in apb.queue_rx]
    apb.queue_rx.clear()
    assert reads == [0x1234, 0xF1, 5, 0, 1 << 10, 0, 0, 0x554D4C4C], [hex(value) for value in reads]
    assert harness.pulses == {"link_restart": 1, "retrain_request": 2}
    assert harness.transfers == 14
    assert harness.back_to_back == 13
    harness.done()


@cocotb.test(timeout_time=WATCHDOG_US * 3, timeout_unit="us")
async def random_traffic(dut):
    """Random reads and writes against random events and status, every cycle checked."""
    harness, apb = await start(dut, seed=77)
    rng = random.Random(2027)
    harness.random_events = 0.05
    addresses = list(REGISTERS) + all_counter_addresses() + [0x03C, 0x0C0, 0x400]
    for step in range(1500):
        if step % 50 == 0:
            harness.status = rng.getrandbits(STATUS.width) & ~(7 << STATUS.offsets["state"])
            harness.status |= rng.choice([LINK_LOCK, LINK_UP, LINK_EXCHANGE, LINK_FAILED]) << STATUS.offsets["state"]
        address = rng.choice(addresses) | rng.randrange(4)
        error = not mapped(address)
        if rng.random() < 0.35:
            data = rng.getrandbits(32)
            if (address & 0xFFC) == CTRL:
                data |= 1
            await apb.write(address, data, strb=rng.randrange(16), error_expected=error)
        else:
            await read(apb, address, error=error)
    assert harness.checked_reads > 900
    harness.done()


# Voted configuration registers: instance under u_registers, offset, stored width
VOTED = [
    ("u_ctrl", CTRL, 5),
    ("u_replay_timer", 0x020, 32),
    ("u_round_trip", 0x024, 30),
    ("u_limits", 0x028, 20),
    ("u_degrade_window", 0x02C, 24),
    ("u_degrade_threshold", 0x030, 16),
    ("u_train_timeout", 0x034, 20),
    ("u_irq.u_enable", IRQ_ENABLE, 11),
]


def voted(dut, path):
    handle = dut.u_registers
    for name in path.split("."):
        handle = getattr(handle, name)
    return handle


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def configuration_upsets(dut):
    """One copy of a configuration register flips in the first access cycle of a read or a write of
    that register. The configuration outputs, irq and the read data stay right, and the copy agrees
    again after the next edge."""
    harness, apb = await start(dut, seed=5)
    rng = random.Random(1107)

    # Values away from the reset values, and every cause set, so an enable flip would show at irq
    await apb.write(CTRL, 0x0000_0091)
    await apb.write(0x020, 0x1234_5678)
    await apb.write(0x024, 0x0ABC_DEF1)
    await apb.write(0x028, 0x00A5_0937)
    await apb.write(0x02C, 0x0012_3456)
    await apb.write(0x030, 0x0000_9ABC)
    await apb.write(0x034, 0x000D_EF01)
    await apb.write(IRQ_ENABLE, 0x2AA)
    harness.events_now = [EVENTS.pack(retrain=1, degrade=1, ingress_drop=1, flit_uncorrectable=1)]
    harness.events_now += [EVENTS.pack(replay_escalation=1, protocol_error=1, hold_overflow=1)]
    for _ in range(4):
        await RisingEdge(dut.clk)
    assert int(dut.irq.value) == 1

    upsets = 0
    for path, address, width in VOTED:
        for copy in range(3):
            for writing in (False, True):
                bit = rng.randrange(width)
                vote = voted(dut, path)
                data = rng.getrandbits(32)
                if address == CTRL:
                    data &= ~0x6
                await FallingEdge(dut.clk)
                await Timer(1, "ns")
                dut.apb_psel.value = 1
                dut.apb_penable.value = 0
                dut.apb_pwrite.value = int(writing)
                dut.apb_paddr.value = address
                dut.apb_pwdata.value = data
                dut.apb_pstrb.value = rng.randrange(16) if writing else 0
                await RisingEdge(dut.clk)
                dut.apb_penable.value = 1
                handle = getattr(vote, f"copy{copy}_q")
                handle.value = int(handle.value) ^ (1 << bit)
                upsets += 1
                first_ready, cycles, _ = await complete(dut)
                assert (first_ready, cycles) == (0, 2), f"{path} copy {copy} bit {bit}"
                await ReadOnly()
                copies = [int(getattr(vote, f"copy{index}_q").value) for index in range(3)]
                assert copies == [copies[0]] * 3, f"{path} copy {copy} bit {bit} not scrubbed"
                assert await read(apb, address) == harness.model.read(address, 0), path

    assert upsets == 48
    assert int(dut.irq.value) == harness.model.irq()
    harness.done()


async def input_upset(dut, path):
    """Every bit of one copy of a vote register of the inputs, the pulses or the causes inverted
    for a cycle while the link is up. No cause, count, pulse or irq may follow from it."""
    harness, apb = await start(dut, seed=9)
    harness.status = STATUS.pack(state=LINK_UP)
    for _ in range(4):
        await RisingEdge(dut.clk)
    await apb.write(IRQ_ENABLE, 0x7FF)
    await apb.write(IRQ_STATUS, 0x7FF)
    assert await read(apb, IRQ_STATUS) == 0
    assert int(dut.irq.value) == 0

    # Upset just after an edge, so that a plain flop would hold it for a whole cycle
    vote = voted(dut, path)
    width = len(vote.copy0_q)
    values = [int(getattr(vote, f"copy{index}_q").value) for index in range(3)]
    assert values == [values[0]] * 3, f"{path}: copies differ before the upset"
    await RisingEdge(dut.clk)
    await Timer(1, "ns")
    vote.copy2_q.value = values[0] ^ ((1 << width) - 1)
    for _ in range(4):
        await RisingEdge(dut.clk)
    await ReadOnly()
    copies = [int(getattr(vote, f"copy{index}_q").value) for index in range(3)]
    assert copies == values, f"{path}: copies {copies} not scrubbed back to {values[0]}"
    assert not harness.errors, f"{path}: " + "; ".join(harness.errors[:4])
    assert int(dut.irq.value) == 0, f"{path}: irq raised"

    assert await read(apb, IRQ_STATUS) == 0, f"{path}: cause set"
    for address in all_counter_addresses():
        await read(apb, address)
    assert not harness.errors, f"{path}: " + "; ".join(harness.errors[:4])
    harness.done()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def events_copy(dut):
    """Every registered event raised in one copy."""
    await input_upset(dut, "u_events_vote")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def state_copy(dut):
    """The registered state moved from up in one copy."""
    await input_upset(dut, "u_state_vote")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def previous_state_copy(dut):
    """previous_state moved from up in one copy."""
    await input_upset(dut, "u_previous_vote")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def irq_status_copy(dut):
    """Every IRQ_STATUS bit raised in one copy, with every cause enabled."""
    await input_upset(dut, "u_irq.u_status")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def pulse_copy(dut):
    """link_restart and retrain_request raised in one copy."""
    await input_upset(dut, "u_pulse_vote")


# Bits of the voted response: pready, pslverr and prdata
RESPONSE_READY = 33
RESPONSE_ERROR = 32


async def upset_transfer(dut, vote, address, writing, data, copy, cycle, bit):
    """One transfer with bit `bit` of one response copy inverted just after the edge that starts
    access cycle `cycle` (0 is the wait state, 1 the ready cycle). Returns (pready per access
    cycle, prdata and pslverr in the ready cycle)."""
    await FallingEdge(dut.clk)
    await Timer(1, "ns")
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = int(writing)
    dut.apb_paddr.value = address
    dut.apb_pwdata.value = data
    dut.apb_pstrb.value = 0xF if writing else 0
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    ready_seen = []
    result = None
    for access_cycle in range(4):
        if access_cycle == cycle:
            handle = getattr(vote, f"copy{copy}_q")
            handle.value = int(handle.value) ^ (1 << bit)
        await FallingEdge(dut.clk)
        await ReadOnly()
        ready = int(dut.apb_pready.value)
        ready_seen.append(ready)
        if ready:
            result = (int(dut.apb_prdata.value), int(dut.apb_pslverr.value))
            break
        await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_pstrb.value = 0
    return ready_seen, result


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def response_upsets(dut):
    """One copy of the registered response (ready, error or a data bit) flips in the wait state or
    in the ready cycle of a read or a write. Every transfer still takes exactly one wait state with
    the model's data and no error, is decoded once, and the copies agree again after the edge."""
    harness, apb = await start(dut, seed=12)
    rng = random.Random(1211)
    await apb.write(0x020, 0x1234_5678)
    await apb.write(0x02C, 0x0065_4321)
    vote = voted(dut, "u_response_vote")

    upsets = 0
    for copy in range(3):
        for cycle in (0, 1):
            for bit in (RESPONSE_READY, RESPONSE_ERROR, rng.randrange(32)):
                for writing in (False, True):
                    address = rng.choice([0x020, 0x02C, 0x000])
                    if writing:
                        address = rng.choice([0x020, 0x02C])
                    data = rng.getrandbits(24)
                    case = f"copy {copy} cycle {cycle} bit {bit} {'write' if writing else 'read'}"
                    ready_seen, result = await upset_transfer(dut, vote, address, writing, data, copy,
                                                              cycle, bit)
                    upsets += 1
                    assert ready_seen == [0, 1], f"{case}: pready per access cycle {ready_seen}"
                    await ReadOnly()
                    copies = [int(getattr(vote, f"copy{index}_q").value) for index in range(3)]
                    assert copies == [copies[0]] * 3, f"{case}: copies not scrubbed"
                    assert result[1] == 0, f"{case}: pslverr"
                    if writing:
                        assert await read(apb, address) == data, f"{case}: write not applied once"
                    else:
                        expected = harness.model.read(address, 0)
                        assert result[0] == expected, f"{case}: read 0x{result[0]:08x}, expected 0x{expected:08x}"
                    assert not harness.errors, f"{case}: " + "; ".join(harness.errors[:4])

    assert upsets == 36
    assert harness.transfers >= 2 + 36 + 18
    harness.done()


def unit_files(unit):
    # The unit list holds only the unit's own files, after the package here
    listing = rtl_root() / unit / f"um_{unit}.f"
    return [f"{unit}/{name}" for name in listing.read_text().split()]


def test_registers():
    run(
        name="control_registers",
        toplevel="um_registers_tb",
        rtl=["um_pkg.sv", "lib/um_vote_reg.sv"] + unit_files("registers"),
        sources=[
            "dv/tests/unit/registers/um_registers_tb.sv",
            "dv/checkers/um_reset_seen.sv",
            "dv/checkers/um_registers_checker.sv",
        ],
    )


if __name__ == "__main__":
    pytest.main([__file__])
