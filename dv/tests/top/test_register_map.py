"""Register map at the ports of one link, from the tables of the interface document."""

import random
import sys
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.apb import ApbBus
from cocotbext.axi import AxiStreamFrame

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import modelpath  # noqa: E402,F401

from env import (  # noqa: E402
    COUNTER_NAMES,
    IRQ_CAUSES,
    REG_COUNTERS,
    STATE_NAMES,
    Env,
    TestFailure,
    decode_status,
)
from test_top import SEED, FlitCorrupter  # noqa: E402

# Register map (interface, Registers): offset, access, reset value, bits that read back
RW = "RW"
RO = "RO"
W1C = "W1C"
REGISTERS = {
    "ID": (0x000, RO, 0x554D4C4C, None),
    "VERSION": (0x004, RO, 0x00000009, None),
    "CTRL": (0x008, RW, 0x000000F1, 0x000000F1),
    "STATUS": (0x00C, RO, None, 0xFFFF03FF),
    "LANE_STATUS": (0x010, RO, None, 0x0000FFFF),
    "IRQ_STATUS": (0x014, W1C, 0x00000000, 0x000007FF),
    "IRQ_ENABLE": (0x018, RW, 0x00000000, 0x000007FF),
    "FATAL_CAUSE": (0x01C, RO, 0x00000000, 0x000000FF),
    "REPLAY_TIMER": (0x020, RW, 0x02000400, 0xFFFFFFFF),
    "ROUND_TRIP": (0x024, RW, 0x130340A0, 0x3FFFFFFF),
    "LIMITS": (0x028, RW, 0x00100448, 0x00FF0FFF),
    "DEGRADE_WINDOW": (0x02C, RW, 0x00010000, 0x00FFFFFF),
    "DEGRADE_THRESHOLD": (0x030, RW, 0x00000800, 0x0000FFFF),
    "TRAIN_TIMEOUT": (0x034, RW, 0x00004000, 0x000FFFFF),
    "OCCUPANCY": (0x038, RO, 0x00000000, 0x00003F7F),
}
COUNTERS = {}
for lane in range(4):
    COUNTERS[f"LANE_CORRECTED{lane}"] = 0x040 + 4 * lane
    COUNTERS[f"LANE_BLOCK_ERRORS{lane}"] = 0x050 + 4 * lane
for index, name in enumerate(COUNTER_NAMES):
    COUNTERS[name] = REG_COUNTERS + 4 * index
for lane in range(4):
    COUNTERS[f"LANE_UNCORRECTABLE{lane}"] = 0x0B0 + 4 * lane
COUNTERS["RECEIVE_DISCARDED"] = 0x0C0
RW_TIMERS = ["REPLAY_TIMER", "ROUND_TRIP", "LIMITS", "DEGRADE_WINDOW", "DEGRADE_THRESHOLD", "TRAIN_TIMEOUT"]

# Addresses that are not listed: the gap below the counters, the space above the last register,
# and copies of CTRL and ID with one upper address bit set
UNLISTED = [0x03C, 0x0C4, 0x0C8, 0x0FC, 0x100, 0x108, 0x208, 0x408, 0x808, 0xFFC]

CTRL_RESTART = 0x02
CTRL_RETRAIN = 0x04
CTRL_RUN = 0xF1
CAUSE = {name: 1 << bit for bit, name in enumerate(IRQ_CAUSES)}
# causes that a clean link that stays up never raises
QUIET_CAUSES = ["LINK_DOWN", "RETRAIN", "DEGRADE", "FATAL", "FAR_RESET", "ESCALATION", "HOLD_OVERFLOW"]
STATE_LOCK = 1
STATE_EXCHANGE = 2
STATE_CHECK = 3
STATE_UP = 4
WIDTH_X4 = 3
# TX_MAP and RX_MAP at x4, slot i on logical lane i
MAPS_X4 = 0xE4E4
TRAIN_TIMEOUT_MARK = 0x5000
RESET_LONG = 5
MAP_CYCLES = 20_000
# RW values a little off the reset values, which the link runs with as well
MOVED = {
    "IRQ_ENABLE": 0x000007FF,
    "REPLAY_TIMER": 0x02100410,
    "ROUND_TRIP": 0x130340A8,
    "LIMITS": 0x00110559,
    "DEGRADE_WINDOW": 0x00010100,
    "DEGRADE_THRESHOLD": 0x00000900,
    "TRAIN_TIMEOUT": 0x00004100,
}
RANDOM_TRANSFERS = 300
BROKEN_LANE = 1
BROKEN_BLOCKS = 2


class SetupError(RuntimeError):
    """The test did not reach the state it checks."""


@dataclass
class Transfer:
    address: int
    data: int | None = None  # None for a read
    strobe: int = 0xF
    gap: int = 0  # idle cycles in front of the setup phase
    prot: int = 0


@dataclass
class Response:
    transfer: Transfer
    waits: int
    data: int
    error: int
    cycle: int
    faults: list = field(default_factory=list)


class Apb:
    """APB transfers driven by hand on one side, each access cycle sampled, with a watcher of the rules
    that hold in every cycle."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.bus = ApbBus.from_prefix(env.dut, f"{side.prefix}apb")
        self.irq = getattr(env.dut, f"{side.prefix}irq")
        self.violations = []
        cocotb.start_soon(self._watch())

    def outputs(self):
        bus = self.bus
        return int(bus.pready.value), bus.prdata.value.to_unsigned(), int(bus.pslverr.value), int(self.irq.value)

    async def _watch(self):
        # The testbench drives the APB inputs, rst_n and the lanes at the falling edge, so an output
        # that moves between the edges depends on an input through logic
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            at_edge = self.outputs()
            await FallingEdge(dut.clk)
            await ReadOnly()
            ready, data, error, irq = self.outputs()
            if (ready, data, error, irq) != at_edge:
                self.violations.append(
                    f"cycle {self.env.cycle}: pready/prdata/pslverr/irq went from {at_edge} to "
                    f"{(ready, data, error, irq)} between the clock edges"
                )
            if not ready and (data or error):
                self.violations.append(f"cycle {self.env.cycle}: prdata {data:#x} pslverr {error} with pready low")

    def drive_setup(self, transfer):
        bus = self.bus
        bus.psel.value = 1
        bus.penable.value = 0
        bus.paddr.value = transfer.address
        bus.pwrite.value = int(transfer.data is not None)
        bus.pwdata.value = transfer.data or 0
        bus.pstrb.value = transfer.strobe if transfer.data is not None else 0
        bus.pprot.value = transfer.prot

    def idle(self):
        bus = self.bus
        bus.psel.value = 0
        bus.penable.value = 0
        bus.pwrite.value = 0
        bus.pstrb.value = 0

    async def access(self, transfer, limit=16):
        """Hold the access phase from this cycle until pready, sampling each cycle. Returns at the
        falling edge of the cycle after the completion."""
        dut = self.env.dut
        self.bus.penable.value = 1
        waits = 0
        faults = []
        while True:
            await ReadOnly()
            ready = int(self.bus.pready.value)
            data = self.bus.prdata.value.to_unsigned()
            error = int(self.bus.pslverr.value)
            if ready:
                break
            waits += 1
            if waits > limit:
                raise TestFailure(f"no pready within {limit} cycles of an access to {transfer.address:#x}")
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
        if transfer.data is not None and data:
            faults.append(f"prdata {data:#x} in a write")
        response = Response(transfer, waits, data, error, self.env.cycle, faults)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        return response

    async def run(self, transfers):
        """The transfers back to back, each setup phase in the cycle after the previous completion."""
        await FallingEdge(self.env.dut.clk)
        responses = []
        for transfer in transfers:
            if transfer.gap:
                self.idle()
                for _ in range(transfer.gap):
                    await RisingEdge(self.env.dut.clk)
                await FallingEdge(self.env.dut.clk)
            self.drive_setup(transfer)
            await RisingEdge(self.env.dut.clk)
            await FallingEdge(self.env.dut.clk)
            responses.append(await self.access(transfer))
        self.idle()
        for response in responses:
            if response.waits != 1:
                self.env.fail(f"access to {response.transfer.address:#x} had {response.waits} wait states, expected 1")
            for fault in response.faults:
                self.env.fail(f"access to {response.transfer.address:#x}: {fault}")
        return responses

    async def read(self, address, error=0):
        response = (await self.run([Transfer(address)]))[0]
        self.expect_error(response, error)
        return response.data

    async def write(self, address, data, strobe=0xF, error=0):
        response = (await self.run([Transfer(address, data, strobe)]))[0]
        self.expect_error(response, error)
        return response

    def expect_error(self, response, error):
        transfer = response.transfer
        if response.error != error:
            kind = "read" if transfer.data is None else "write"
            self.env.fail(f"{kind} of {transfer.address:#05x} has pslverr {response.error}, expected {error}")

    def check(self):
        for text in self.violations[:4]:
            self.env.fail(text)


def expect(env, what, seen, expected):
    if seen != expected:
        env.fail(f"{what} reads {seen:#x}, expected {expected:#x}")


def strobed(old, data, strobe):
    mask = sum(0xFF << (8 * byte) for byte in range(4) if strobe >> byte & 1)
    return (old & ~mask) | (data & mask)


async def read_all(apb):
    values = {}
    for name, (address, _, _, _) in REGISTERS.items():
        values[name] = await apb.read(address)
    for name, address in COUNTERS.items():
        values[name] = await apb.read(address)
    return values


class IrqWatch:
    """The level of one side's irq in every cycle, from the watch's start."""

    def __init__(self, env, side):
        self.env = env
        self.irq = getattr(env.dut, f"{side.prefix}irq")
        self.levels = {}
        cocotb.start_soon(self._watch())

    async def _watch(self):
        while True:
            await FallingEdge(self.env.dut.clk)
            await ReadOnly()
            self.levels[self.env.cycle] = int(self.irq.value)

    def high_between(self, first, last):
        return [cycle for cycle in range(first, last + 1) if self.levels.get(cycle)]

    def first_change(self, since, level, limit=8):
        for cycle in range(since, since + limit + 1):
            if self.levels.get(cycle) == level:
                return cycle - since
        return None


# Reset values, access types, decode and strobes


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def map_reset_and_access(dut):
    """A leaves reset while B is held in it, so A stays in lock with no lane locked. Every register reads
    its reset value, every counter zero and irq is low. All ones written to each RW register read back as
    its fields, RO registers and the counters take a write without error and W1C and W1P bits read zero.
    Each RW register takes its bytes one strobe at a time, a write without strobes changes nothing, and
    bits 1:0 of the address are ignored. Every unlisted address reads zero with pslverr, and a write
    there changes no register. Transfers back to back and 300 random transfers with any apb_pprot
    match the register table. Every access has one wait state, and no APB output or irq moves between
    the clock edges."""
    env = Env(dut, mode="pair", seed=SEED + 401)
    # B's release lies past the watchdog, so the start runs on alone
    cocotb.start_soon(env.start(release_b=10 * MAP_CYCLES, max_cycles=MAP_CYCLES))
    await RisingEdge(dut.clk)
    while env.in_reset[env.a.name]:
        await RisingEdge(dut.clk)
    apb = Apb(env, env.a)
    irq = IrqWatch(env, env.a)
    await env.cycles(4)

    # Reset values
    values = await read_all(apb)
    for name, (_, _, reset, _) in REGISTERS.items():
        if reset is not None:
            expect(env, name, values[name], reset)
    for name in COUNTERS:
        expect(env, name, values[name], 0)
    status = decode_status(values["STATUS"])
    dut._log.info(f"A after reset: STATUS {values['STATUS']:#x} ({STATE_NAMES[status['state']]}), "
                  f"LANE_STATUS {values['LANE_STATUS']:#x}")
    # the lane maps are not given outside check and up
    if status["state"] not in (0, 1) or values["STATUS"] & 0x0000FFF8:
        env.fail(f"STATUS reads {values['STATUS']:#x} in lock with no lane locked, expected no width and no session")
    expect(env, "LANE_STATUS with the far end in reset", values["LANE_STATUS"], 0)

    # All ones to every register
    for name, (address, access, reset, readable) in REGISTERS.items():
        before = await apb.read(address)
        if name == "CTRL":
            # every bit but RESTART and RETRAIN
            await apb.write(address, 0xFFFFFFFF & ~(CTRL_RESTART | CTRL_RETRAIN))
            expect(env, "CTRL after all ones but the pulses", await apb.read(address), CTRL_RUN)
            continue
        await apb.write(address, 0xFFFFFFFF)
        after = await apb.read(address)
        if access == RW:
            expect(env, f"{name} after all ones", after, readable)
        elif access == W1C:
            expect(env, f"{name} after all ones", after, 0)
        elif name not in ("STATUS", "LANE_STATUS"):
            expect(env, f"{name} after a write of all ones", after, before)
    for name, address in COUNTERS.items():
        await apb.write(address, 0xFFFFFFFF)
        expect(env, f"{name} after a write", await apb.read(address), 0)
    for name in ["IRQ_ENABLE"] + RW_TIMERS:
        address, _, reset, _ = REGISTERS[name]
        await apb.write(address, reset)
        expect(env, f"{name} restored", await apb.read(address), reset)

    # W1P bits read zero, and a retrain outside up is ignored
    address = REGISTERS["CTRL"][0]
    await apb.write(address, CTRL_RUN | CTRL_RETRAIN)
    expect(env, "CTRL after a RETRAIN pulse", await apb.read(address), CTRL_RUN)
    await apb.write(address, CTRL_RUN | CTRL_RESTART)
    expect(env, "CTRL after a RESTART pulse", await apb.read(address), CTRL_RUN)

    # One strobe at a time
    for name in ["IRQ_ENABLE"] + RW_TIMERS:
        address, _, reset, readable = REGISTERS[name]
        value = reset
        for data, strobe in ((0xFFFFFFFF, 0x0), (0xA5C3E781, 0x1), (0x5A3C7E18, 0x2), (0x96F0690F, 0x4),
                             (0xC33CA55A, 0x8), (0x00000000, 0x5), (0xFFFFFFFF, 0xA)):
            await apb.write(address, data, strobe)
            value = strobed(value, data, strobe) & readable
            expect(env, f"{name} after {data:#010x} with strobes {strobe:#x}", await apb.read(address), value)
        await apb.write(address, reset)
    address = REGISTERS["CTRL"][0]
    await apb.write(address, 0x00000000, 0xE)
    expect(env, "CTRL after zero with strobes 0xE", await apb.read(address), CTRL_RUN)
    await apb.write(address, 0x00000031, 0x1)
    expect(env, "CTRL after 0x31 with strobe 0x1", await apb.read(address), 0x31)
    await apb.write(address, CTRL_RUN, 0x1)
    expect(env, "CTRL restored", await apb.read(address), CTRL_RUN)

    # Address bits 1:0
    for offset in (1, 2, 3):
        expect(env, f"ID at {offset:#x}", await apb.read(REGISTERS["ID"][0] + offset), REGISTERS["ID"][2])
    address = REGISTERS["TRAIN_TIMEOUT"][0]
    await apb.write(address + 3, TRAIN_TIMEOUT_MARK)
    expect(env, "TRAIN_TIMEOUT written at offset 3", await apb.read(address), TRAIN_TIMEOUT_MARK)
    await apb.write(address, REGISTERS["TRAIN_TIMEOUT"][2])

    # Unlisted addresses
    before = await read_all(apb)
    for address in UNLISTED:
        expect(env, f"unlisted {address:#05x}", await apb.read(address, error=1), 0)
        await apb.write(address, 0x00000000, error=1)
        await apb.write(address, 0xFFFFFFFF, error=1)
    after = await read_all(apb)
    for name, value in before.items():
        if name not in ("STATUS", "LANE_STATUS") and after[name] != value:
            env.fail(f"{name} went from {value:#x} to {after[name]:#x} over writes to unlisted addresses")

    # Back to back: writes, reads and refused accesses with no idle cycle between them
    timer = REGISTERS["REPLAY_TIMER"][0]
    transfers = [
        Transfer(timer, 0x12345678),
        Transfer(timer),
        Transfer(UNLISTED[0]),
        Transfer(REGISTERS["ID"][0]),
        Transfer(timer, REGISTERS["REPLAY_TIMER"][2], 0x3),
        Transfer(timer),
        Transfer(UNLISTED[1], 0xFFFFFFFF),
        Transfer(timer),
    ]
    responses = await apb.run(transfers)
    expected = [(0, 0), (0x12345678, 0), (0, 1), (REGISTERS["ID"][2], 0), (0, 0), (0x12340400, 0), (0, 1),
                (0x12340400, 0)]
    for index, (response, (data, error)) in enumerate(zip(responses, expected)):
        if response.transfer.data is None and response.data != data:
            env.fail(f"back-to-back transfer {index} reads {response.data:#x}, expected {data:#x}")
        apb.expect_error(response, error)
    await apb.write(timer, REGISTERS["REPLAY_TIMER"][2])

    # Random transfers against the register table, some back to back, with any apb_pprot
    rng = random.Random(SEED + 404)
    model = {name: spec[2] for name, spec in REGISTERS.items() if spec[1] == RW}
    by_address = {spec[0]: name for name, spec in REGISTERS.items()}
    by_address.update({address: name for name, address in COUNTERS.items()})
    transfers = []
    expected = []
    for _ in range(RANDOM_TRANSFERS):
        address = rng.choice(list(by_address) + UNLISTED) | rng.randrange(4)
        name = by_address.get(address & ~3)
        gap = rng.choice((0, 0, 0, 1, 2))
        prot = rng.randrange(8)
        if rng.random() < 0.5:
            data = rng.getrandbits(32)
            strobe = rng.randrange(16)
            transfers.append(Transfer(address, data, strobe, gap, prot))
            expected.append((None, int(name is None)))
            if name in model:
                model[name] = strobed(model[name], data, strobe) & REGISTERS[name][3]
            continue
        transfers.append(Transfer(address, gap=gap, prot=prot))
        if name is None:
            expected.append((0, 1))
        elif name in model:
            expected.append((model[name], 0))
        elif name in ("STATUS", "LANE_STATUS"):
            expected.append((None, 0))
        elif name in COUNTERS:
            expected.append((0, 0))
        else:
            expected.append((REGISTERS[name][2], 0))
    responses = await apb.run(transfers)
    wrong = 0
    for index, (response, (data, error)) in enumerate(zip(responses, expected)):
        transfer = response.transfer
        if data is not None and response.data != data or response.error != error:
            wrong += 1
            kind = "read" if transfer.data is None else f"write {transfer.data:#010x}/{transfer.strobe:#x}"
            env.fail(f"random transfer {index}, {kind} of {transfer.address:#05x}: prdata {response.data:#x} pslverr "
                     f"{response.error}, expected {data if data is None else hex(data)} and {error}")
    dut._log.info(f"{len(responses)} random transfers, {wrong} wrong")
    for name in model:
        address, _, reset, _ = REGISTERS[name]
        await apb.write(address, reset)
        expect(env, f"{name} restored after the random transfers", await apb.read(address), reset)

    high = irq.high_between(min(irq.levels), env.cycle)
    if high:
        env.fail(f"irq high in {len(high)} cycles with no cause set, first {high[0]}")
    apb.check()
    env.check()


# Interrupt enable and clear, W1P strobes and counters while up


async def follow_status(env, apb, limit):
    """Read STATUS back to back until up with a confirmed session. The widths must read none in lock
    and exchange and a width in check and up. Returns each state seen with its widths, in order."""
    seen = []
    start = env.cycle
    while True:
        value = await apb.read(REGISTERS["STATUS"][0])
        state, widths = value & 7, ((value >> 3) & 3, (value >> 5) & 3)
        entry = (STATE_NAMES[state] if state < len(STATE_NAMES) else state, widths)
        if not seen or seen[-1] != entry:
            seen.append(entry)
            if state in (STATE_LOCK, STATE_EXCHANGE) and widths != (0, 0):
                env.fail(f"STATUS reads {value:#x}: widths {widths} in {entry[0]}, expected none")
            if state in (STATE_CHECK, STATE_UP) and 0 in widths:
                env.fail(f"STATUS reads {value:#x}: widths {widths} in {entry[0]}, expected a width")
        if state == STATE_UP and value >> 8 & 1:
            return seen
        if env.cycle - start > limit:
            raise TestFailure(f"A not up within {limit} cycles, STATUS {value:#x}")


async def wait_up(env):
    took = await env.wait_up_both(limit=30_000)
    env.log.info(f"link up with a confirmed session {took} cycles after the checks began")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def map_irq_and_counters(dut):
    """With IRQ_ENABLE clear, irq stays low while the link comes up and LINK_UP is set. Enabling only causes
    that are clear leaves irq low, enabling LINK_UP raises it in the cycle after the write's first
    access cycle, and writes of zero, of other bits or without strobes leave the cause set, until a
    one clears it and irq falls the same way. STATUS reads no width in lock and exchange and x4 in
    check and up, at bring-up and through a retrain. FLITS_SENT at A and FLITS_RECEIVED at B equal the
    new payload flits on the lanes, a write without strobes leaves a counter alone, and one strobe
    clears it. Over one uncorrectable flit, the replay, NAK and UNCORRECTABLE counters follow the
    lanes and neither flit counter counts the replay. OCCUPANCY stays in its fields under traffic and
    reads zero once the link is quiet, and STATUS and LANE_STATUS show x4 with lanes in order and
    their reserved bits zero. CTRL writes of the RESTART and RETRAIN bits without their byte strobe
    do nothing. A RETRAIN pulse sets the RETRAIN, LINK_DOWN and LINK_UP causes, raises irq and keeps
    the session, and CTRL reads back without the pulse."""
    env = Env(dut, mode="pair", seed=SEED + 402)
    await env.start(max_cycles=120_000)
    apb = Apb(env, env.a)
    irq = IrqWatch(env, env.a)
    start = env.cycle
    seen = await follow_status(env, apb, 30_000)
    dut._log.info(f"A's STATUS through the bring-up: {seen}")
    await wait_up(env)
    reg = {name: spec[0] for name, spec in REGISTERS.items()}

    # Causes with irq masked
    causes = await apb.read(reg["IRQ_STATUS"])
    dut._log.info(f"A IRQ_STATUS {causes:#x} once up")
    if not causes & CAUSE["LINK_UP"]:
        env.fail(f"A's IRQ_STATUS reads {causes:#x} once up, without LINK_UP")
    set_quiet = [name for name in QUIET_CAUSES if causes & CAUSE[name]]
    if set_quiet:
        env.fail(f"A's IRQ_STATUS has {set_quiet} after a clean link-up")
    high = irq.high_between(start, env.cycle)
    if high:
        env.fail(f"irq high with IRQ_ENABLE clear, first in cycle {high[0]}")
    quiet = sum(CAUSE[name] for name in QUIET_CAUSES)
    await apb.write(reg["IRQ_ENABLE"], quiet)
    mark = env.cycle
    await env.cycles(20)
    high = irq.high_between(mark, env.cycle)
    if high:
        env.fail(f"irq high with only clear causes enabled, first in cycle {high[0]}")

    # Enable, failed clears, clear
    # A write takes effect at the end of its first access cycle, so irq follows in the cycle after it
    decode = (await apb.write(reg["IRQ_ENABLE"], quiet | CAUSE["LINK_UP"])).cycle - 1
    await env.cycles(4)
    rise = irq.first_change(decode, 1)
    dut._log.info(f"irq high {rise} cycles after the first access cycle of the IRQ_ENABLE write")
    if rise != 1:
        env.fail(f"irq high {rise} cycles after the first access cycle of enabling a set cause, expected 1")
    for data, strobe in ((0, 0xF), (0xFFFFFFFE, 0xF), (CAUSE["LINK_UP"], 0x0), (CAUSE["LINK_UP"], 0xE)):
        await apb.write(reg["IRQ_STATUS"], data, strobe)
        value = await apb.read(reg["IRQ_STATUS"])
        if not value & CAUSE["LINK_UP"]:
            env.fail(f"LINK_UP cleared by a write of {data:#x} with strobes {strobe:#x}")
    await env.cycles(2)
    if rise is not None:
        low = [cycle for cycle in range(decode + rise, env.cycle) if not irq.levels.get(cycle)]
        if low:
            env.fail(f"irq low in {len(low)} cycles while LINK_UP stayed set and enabled, first {low[0]}")
    decode = (await apb.write(reg["IRQ_STATUS"], CAUSE["LINK_UP"], 0x1)).cycle - 1
    await env.cycles(4)
    fall = irq.first_change(decode, 0)
    dut._log.info(f"irq low {fall} cycles after the first access cycle of the W1C write")
    if fall != 1:
        env.fail(f"irq low {fall} cycles after the first access cycle of the W1C of its only cause, expected 1")
    expect(env, "IRQ_STATUS LINK_UP after its W1C", await apb.read(reg["IRQ_STATUS"]) & CAUSE["LINK_UP"], 0)

    # Traffic, then the counters against the lanes
    await env.traffic(env.a, 8)
    await env.traffic(env.b, 4)
    for _ in range(12):
        occupancy = await apb.read(reg["OCCUPANCY"])
        if occupancy & ~REGISTERS["OCCUPANCY"][3] or occupancy & 0x7F > 64 or occupancy >> 8 > 32:
            env.fail(f"OCCUPANCY reads {occupancy:#x} under traffic")
        await env.cycles(50)
    await env.drain(limit=30_000)
    await env.cycles(400)
    sent = await apb.read(COUNTERS["FLITS_SENT"])
    received = await env.b.read(COUNTERS["FLITS_RECEIVED"])
    flits = env.mon_ab.counts["new_payload"]
    dut._log.info(f"FLITS_SENT A {sent}, FLITS_RECEIVED B {received}, new payload flits A->B {flits}")
    expect(env, "A FLITS_SENT", sent, flits)
    expect(env, "B FLITS_RECEIVED", received, flits)
    expect(env, "A OCCUPANCY once quiet", await apb.read(reg["OCCUPANCY"]), 0)
    status = await apb.read(reg["STATUS"])
    fields = decode_status(status)
    if (fields["state"], (status >> 3) & 3, (status >> 5) & 3, fields["session"], fields["confirmed"]) != (
        STATE_UP, WIDTH_X4, WIDTH_X4, 1, 1
    ) or status & ~REGISTERS["STATUS"][3] or status >> 16 != MAPS_X4:
        env.fail(f"A's STATUS reads {status:#x} up at x4")
    expect(env, "A LANE_STATUS up at x4", await apb.read(reg["LANE_STATUS"]), 0x0FFF)

    # Counter clears
    await apb.write(COUNTERS["FLITS_SENT"], 0xFFFFFFFF, 0x0)
    expect(env, "FLITS_SENT after a write without strobes", await apb.read(COUNTERS["FLITS_SENT"]), sent)
    await apb.write(COUNTERS["FLITS_SENT"], 0x00000000, 0x8)
    expect(env, "FLITS_SENT after a write with strobe 0x8", await apb.read(COUNTERS["FLITS_SENT"]), 0)

    # One uncorrectable flit: its replay is neither a new flit sent nor a second flit received
    names = ("REPLAYS_SELECTIVE", "REPLAYS_GOBACK")
    a_before = {name: await apb.read(COUNTERS[name]) for name in names}
    b_before = {name: await env.b.read(COUNTERS[name]) for name in ("UNCORRECTABLE", "NAKS_SENT")}
    monitor_before = dict(env.mon_ab.counts)
    naks_before = env.mon_ba.counts["naks"]
    env.mon_ab.policies.append(FlitCorrupter(seq=(env.mon_ab.next_seq + 3) % 1024))
    await env.traffic(env.a, 3)
    await env.drain(limit=20_000)
    await env.cycles(400)
    counts = env.mon_ab.counts
    dut._log.info(f"after one lost flit: {env.summary()}")
    expect(env, "A FLITS_SENT since its clear", await apb.read(COUNTERS["FLITS_SENT"]), counts["new_payload"] - flits)
    expect(env, "B FLITS_RECEIVED", await env.b.read(COUNTERS["FLITS_RECEIVED"]), counts["new_payload"])
    for name, count in zip(names, ("selective_replays", "goback_replays")):
        expect(env, f"A {name} over the lost flit", await apb.read(COUNTERS[name]) - a_before[name],
               counts[count] - monitor_before[count])
    expect(env, "B UNCORRECTABLE over the lost flit",
           await env.b.read(COUNTERS["UNCORRECTABLE"]) - b_before["UNCORRECTABLE"],
           counts["uncorrectable"] - monitor_before["uncorrectable"])
    expect(env, "B NAKS_SENT over the lost flit", await env.b.read(COUNTERS["NAKS_SENT"]) - b_before["NAKS_SENT"],
           env.mon_ba.counts["naks"] - naks_before)
    if counts["replayed"] == monitor_before["replayed"]:
        env.fail("no replay on the lanes after a lost flit")

    # CTRL pulses without their strobe, then a retrain
    before = {name: await apb.read(COUNTERS[name]) for name in ("RETRAINS", "SESSION_ENDS")}
    for strobe in (0x0, 0x2, 0xC):
        await apb.write(reg["CTRL"], CTRL_RESTART | CTRL_RETRAIN, strobe)
    await env.cycles(300)
    expect(env, "CTRL after the pulses without their strobe", await apb.read(reg["CTRL"]), CTRL_RUN)
    expect(env, "STATE after the pulses without their strobe", (await apb.read(reg["STATUS"])) & 7, STATE_UP)
    for name, value in before.items():
        expect(env, f"{name} after the pulses without their strobe", await apb.read(COUNTERS[name]), value)
    expect(env, "IRQ_STATUS after the pulses without their strobe", await apb.read(reg["IRQ_STATUS"]) & quiet, 0)
    mark = env.cycle
    await apb.write(reg["CTRL"], CTRL_RUN | CTRL_RETRAIN)
    expect(env, "CTRL after a RETRAIN pulse", await apb.read(reg["CTRL"]), CTRL_RUN)
    while (await apb.read(reg["STATUS"])) & 7 == STATE_UP:
        if env.cycle - mark > 200:
            raise TestFailure("A still up 200 cycles after a RETRAIN pulse")
    seen = await follow_status(env, apb, 30_000)
    dut._log.info(f"A's STATUS through the retrain: {seen}")
    await wait_up(env)
    causes = await apb.read(reg["IRQ_STATUS"])
    dut._log.info(f"A IRQ_STATUS {causes:#x} after the retrain")
    for name in ("RETRAIN", "LINK_DOWN", "LINK_UP"):
        if not causes & CAUSE[name]:
            env.fail(f"A's {name} cause is clear after a retrain from up (IRQ_STATUS {causes:#x})")
    if not irq.high_between(mark, env.cycle):
        env.fail("irq never high after the retrain with RETRAIN and LINK_DOWN enabled")
    expect(env, "RETRAINS after one pulse", await apb.read(COUNTERS["RETRAINS"]), before["RETRAINS"] + 1)
    expect(env, "SESSION_ENDS over a retrain", await apb.read(COUNTERS["SESSION_ENDS"]), before["SESSION_ENDS"])
    await apb.write(reg["IRQ_STATUS"], 0x7FF)
    await env.cycles(4)
    if irq.levels.get(env.cycle):
        env.fail("irq high after every cause was cleared")
    apb.check()
    dut._log.info(env.summary())
    env.check()


# Accesses around rst_n


async def stamp(env, into):
    """The testbench's number of this cycle, once the channel loop has counted it."""
    await ReadOnly()
    into.append(env.cycle)


async def reset_with_read(env, apb, address, low_edges, first_access):
    """rst_n low at `low_edges` closing edges from cycle 0, with a read of `address` whose first access
    cycle is `first_access` (0 or 1) and held until pready. Returns (testbench number of cycle 0, cycle of
    pready, prdata, pslverr)."""
    dut = env.dut
    side = apb.side
    transfer = Transfer(address)
    zero = []
    await FallingEdge(dut.clk)
    if first_access == 0:
        apb.drive_setup(transfer)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
    else:
        apb.drive_setup(transfer)
    side.rst_n.value = 0
    env.in_reset[side.name] = True
    cocotb.start_soon(stamp(env, zero))

    async def release():
        for _ in range(low_edges):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        side.rst_n.value = 1
        env.in_reset[side.name] = False

    cocotb.start_soon(release())
    if first_access == 1:
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
    response = await apb.access(transfer, limit=low_edges + 8)
    apb.idle()
    return zero[0], response.cycle - zero[0], response.data, response.error


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def map_restart_and_reset(dut):
    """Every RW register is moved off its reset value, an ingress drop sets INGRESS and traffic runs.
    CTRL.RESTART keeps every register, cause and counter, and the session ends once. A read of
    TRAIN_TIMEOUT held from cycle 1 of a six-cycle rst_n pulse then completes in cycle k + 4 with the
    reset value, with pready low and irq low from cycle 1, although an enabled cause kept irq high up to
    cycle 0, and every register reads its reset value after it. A read whose first access cycle is
    cycle 0 of a one-cycle pulse completes in cycle 1 with the value before the reset, and an unlisted
    address held across a pulse is refused once the block is out of reset."""
    env = Env(dut, mode="pair", seed=SEED + 403)
    await env.start(max_cycles=120_000)
    apb = Apb(env, env.a)
    irq = IrqWatch(env, env.a)
    await wait_up(env)
    reg = {name: spec[0] for name, spec in REGISTERS.items()}
    reset_timeout = REGISTERS["TRAIN_TIMEOUT"][2]

    # Registers across CTRL.RESTART
    for name, value in MOVED.items():
        await apb.write(reg[name], value)
    env.a.sources[0].send_nowait(AxiStreamFrame(bytes(4)))
    await env.traffic(env.a, 3)
    await env.traffic(env.b, 3)
    await env.drain(limit=20_000)
    await env.cycles(200)
    before = await read_all(apb)
    if not before["IRQ_STATUS"] & CAUSE["INGRESS"] or before["INGRESS_DROPS"] != 1:
        env.fail(f"a 4-byte message left IRQ_STATUS {before['IRQ_STATUS']:#x} and INGRESS_DROPS "
                 f"{before['INGRESS_DROPS']}")
    await apb.write(reg["CTRL"], CTRL_RUN | CTRL_RESTART)
    mark = env.cycle
    while (await apb.read(COUNTERS["SESSION_ENDS"])) == before["SESSION_ENDS"]:
        if env.cycle - mark > 20_000:
            raise TestFailure("no session end at A within 20,000 cycles of CTRL.RESTART")
        await env.cycles(32)
    await wait_up(env)
    after = await read_all(apb)
    for name, value in MOVED.items():
        expect(env, f"{name} across CTRL.RESTART", after[name], value)
    expect(env, "CTRL across CTRL.RESTART", after["CTRL"], CTRL_RUN)
    if after["IRQ_STATUS"] & before["IRQ_STATUS"] != before["IRQ_STATUS"]:
        env.fail(f"IRQ_STATUS went from {before['IRQ_STATUS']:#x} to {after['IRQ_STATUS']:#x} across CTRL.RESTART")
    cut = [name for name in COUNTERS if after[name] < before[name]]
    if cut:
        env.fail(f"counters {cut} went down across CTRL.RESTART")
    expect(env, "SESSION_ENDS across CTRL.RESTART", after["SESSION_ENDS"], before["SESSION_ENDS"] + 1)

    # Long pulse with a read held from cycle 1
    await apb.write(reg["IRQ_ENABLE"], CAUSE["LINK_UP"])
    await apb.write(reg["TRAIN_TIMEOUT"], TRAIN_TIMEOUT_MARK)
    await env.cycles(4)
    if not irq.levels.get(env.cycle):
        env.fail("irq low with LINK_UP set and enabled")
    zero, done, data, error = await reset_with_read(env, apb, reg["TRAIN_TIMEOUT"], RESET_LONG + 1, 1)
    dut._log.info(f"read held from cycle 1 of a {RESET_LONG + 1}-cycle pulse completed in cycle {done}, "
                  f"TRAIN_TIMEOUT {data:#x}")
    if done != RESET_LONG + 4:
        env.fail(f"read held from cycle 1 completed in cycle {done}, expected {RESET_LONG + 4}")
    expect(env, "TRAIN_TIMEOUT read held across the reset", data, reset_timeout)
    if error:
        env.fail("read of TRAIN_TIMEOUT held across the reset has pslverr")
    await env.cycles(4)
    if not irq.levels.get(zero):
        env.fail("irq low in cycle 0 of the reset, in which the ports run as in any cycle")
    high = irq.high_between(zero + 1, env.cycle)
    if high:
        env.fail(f"irq high in cycles {[cycle - zero for cycle in high]} of the reset and after it")
    values = await read_all(apb)
    for name, (_, _, reset, _) in REGISTERS.items():
        if reset is not None:
            expect(env, f"{name} after rst_n", values[name], reset)
    for name in COUNTERS:
        expect(env, f"{name} after rst_n", values[name], 0)

    # One-cycle pulse with a read decoded in cycle 0
    await apb.write(reg["TRAIN_TIMEOUT"], TRAIN_TIMEOUT_MARK)
    _, done, data, error = await reset_with_read(env, apb, reg["TRAIN_TIMEOUT"], 1, 0)
    dut._log.info(f"read decoded in cycle 0 of a one-cycle pulse completed in cycle {done}, TRAIN_TIMEOUT {data:#x}")
    if done != 1:
        env.fail(f"read decoded in cycle 0 completed in cycle {done}, expected 1")
    expect(env, "TRAIN_TIMEOUT read in cycle 0", data, TRAIN_TIMEOUT_MARK)
    await env.cycles(4)
    expect(env, "TRAIN_TIMEOUT after the one-cycle pulse", await apb.read(reg["TRAIN_TIMEOUT"]), reset_timeout)

    # Unlisted address held across a one-cycle pulse
    _, done, data, error = await reset_with_read(env, apb, UNLISTED[0], 1, 1)
    dut._log.info(f"unlisted read held from cycle 1 completed in cycle {done} with pslverr {error}")
    if done != 4:
        env.fail(f"unlisted read held from cycle 1 of a one-cycle pulse completed in cycle {done}, expected 4")
    if error != 1 or data:
        env.fail(f"unlisted read held across the reset: prdata {data:#x}, pslverr {error}")

    await env.cycles(20)
    apb.check()
    env.check()


# Accesses in the cycle of an ingress drop


async def drop_with_access(env, apb, transfer, offset, latency):
    """Offer a 4-byte message on A's class 0, which the ingress drops, and start `transfer` so that its
    first access cycle is `offset` cycles after the cycle `latency` after the handshake. Returns the
    handshake cycle and the response, or the handshake cycle alone without a transfer."""
    dut = env.dut
    stream = env.a.sources[0].bus
    await FallingEdge(dut.clk)
    stream.tdata.value = 0x5A5A5A5A
    stream.tkeep.value = 0xF
    stream.tlast.value = 1
    stream.tvalid.value = 1
    for _ in range(200):
        await ReadOnly()
        if int(stream.tready.value):
            break
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
    else:
        raise SetupError("setup: s_axis0_tready of A low for 200 cycles while up")
    taken = env.cycle
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    stream.tvalid.value = 0
    if transfer is None:
        return taken, None

    # setup phase in the cycle before the first access cycle
    setup = taken + latency + offset - 1
    if setup <= taken:
        raise SetupError(f"setup: the drop shows {latency} cycles after the handshake, too early for an access")
    for _ in range(setup - taken - 1):
        await RisingEdge(dut.clk)
    if setup - taken - 1:
        await FallingEdge(dut.clk)
    apb.drive_setup(transfer)
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    response = await apb.access(transfer)
    apb.idle()
    return taken, response


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def map_meets_at_drop(dut):
    """A 4-byte message on A's class 0 is dropped at ingress, which sets INGRESS and counts in
    INGRESS_DROPS. Two drops give the cycle in which the cause sets, from irq, at a fixed distance from
    the handshake. Then a W1C of INGRESS, a read of INGRESS_DROPS and a write to it each have their
    first access cycle one cycle before, in and one cycle after that cycle. The W1C leaves the cause
    set in the first two and clears it in the last, the read returns the count before the drop in the
    first two and after it in the last, and the clear leaves one in the first two and zero in the
    last."""
    env = Env(dut, mode="pair", seed=SEED + 405)
    await env.start(max_cycles=120_000)
    apb = Apb(env, env.a)
    irq = IrqWatch(env, env.a)
    await wait_up(env)
    cause = CAUSE["INGRESS"]
    drops = COUNTERS["INGRESS_DROPS"]
    await apb.write(REGISTERS["IRQ_ENABLE"][0], cause)

    async def clear_cause():
        await env.cycles(8)
        await apb.write(REGISTERS["IRQ_STATUS"][0], cause)
        if await apb.read(REGISTERS["IRQ_STATUS"][0]) & cause:
            raise SetupError("setup: INGRESS still set after its W1C")

    # Where the cause sets
    latencies = []
    for _ in range(2):
        await clear_cause()
        taken, _ = await drop_with_access(env, apb, None, 0, 0)
        await env.cycles(40)
        rise = irq.first_change(taken, 1, limit=40)
        if rise is None:
            raise SetupError("setup: irq not high within 40 cycles of a dropped message")
        latencies.append(rise - 1)
    dut._log.info(f"INGRESS sets at the end of the cycle {latencies} cycles after the handshake")
    if latencies[0] != latencies[1]:
        raise SetupError(f"setup: the drop sets INGRESS {latencies} cycles after the handshake")
    latency = latencies[0]

    # W1C, read and clear around that cycle
    outcomes = {}
    for kind in ("w1c", "read", "clear"):
        for offset in (-1, 0, 1):
            await clear_cause()
            count = await apb.read(drops)
            if kind == "w1c":
                transfer = Transfer(REGISTERS["IRQ_STATUS"][0], cause)
            elif kind == "read":
                transfer = Transfer(drops)
            else:
                transfer = Transfer(drops, 0)
            taken, response = await drop_with_access(env, apb, transfer, offset, latency)
            await env.cycles(40)
            rise = irq.first_change(taken, 1, limit=40)
            if rise is None or rise - 1 != latency:
                raise SetupError(f"setup: INGRESS set {rise} cycles after the handshake, calibrated {latency + 1}")
            if response.waits != 1:
                env.fail(f"{kind} at {offset:+d} had {response.waits} wait states")
            if kind == "w1c":
                outcomes[kind, offset] = int(bool(await apb.read(REGISTERS["IRQ_STATUS"][0]) & cause))
            elif kind == "read":
                outcomes[kind, offset] = response.data - count
            else:
                outcomes[kind, offset] = await apb.read(drops)
    dut._log.info(f"outcomes by first access cycle relative to the cause's: {outcomes}")
    expected = {
        ("w1c", -1): 1, ("w1c", 0): 1, ("w1c", 1): 0,
        ("read", -1): 0, ("read", 0): 0, ("read", 1): 1,
        ("clear", -1): 1, ("clear", 0): 1, ("clear", 1): 0,
    }
    for key, value in expected.items():
        if outcomes[key] != value:
            kind, offset = key
            what = {"w1c": "INGRESS after a W1C", "read": "the read's increment over the count before",
                    "clear": "INGRESS_DROPS after a clear"}[kind]
            env.fail(f"{what} whose first access cycle is {offset:+d} from the drop's: {outcomes[key]}, "
                     f"expected {value}")
    apb.check()
    env.check()


# Block errors by logical lane


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def map_block_errors_reversed(dut):
    """The A->B lanes are wired in reverse, so B receives A's transmit lane 1 on its physical lane 2.
    Once up, the next two alignment blocks of A's lane 1 are broken on the channel. B counts exactly
    two block errors, in LANE_BLOCK_ERRORS1, none on the other lanes, and the link stays up at x4 with
    every lane locked and no degrade."""
    env = Env(dut, mode="pair", seed=SEED + 406, reversed_lanes=(True, False))
    await env.start(max_cycles=120_000)
    await wait_up(env)
    apb = Apb(env, env.b)
    block_errors = [COUNTERS[f"LANE_BLOCK_ERRORS{lane}"] for lane in range(4)]
    before = [await apb.read(address) for address in block_errors]
    status = await apb.read(REGISTERS["STATUS"][0])
    if not decode_status(status)["reversed"]:
        raise SetupError(f"setup: B's STATUS reads {status:#x}, without REVERSED")

    broken = []

    def next_two(block):
        broken.append(block.lane)
        return len(broken) <= BROKEN_BLOCKS

    env.ab.corrupt_blocks(BROKEN_LANE, next_two)
    start = env.cycle
    while len(broken) <= BROKEN_BLOCKS:
        if env.cycle - start > (BROKEN_BLOCKS + 2) * 1025:
            raise SetupError(f"setup: {len(broken)} blocks on A's lane {BROKEN_LANE} in {env.cycle - start} cycles")
        await env.cycles(64)
    env.ab.heal_blocks(BROKEN_LANE)
    await env.cycles(200)
    counts = [await apb.read(address) - base for address, base in zip(block_errors, before)]
    dut._log.info(f"B block errors per logical lane {counts} after {BROKEN_BLOCKS} broken blocks on A's lane "
                  f"{BROKEN_LANE}, lane numbers read {broken}")
    expected = [BROKEN_BLOCKS if lane == BROKEN_LANE else 0 for lane in range(4)]
    if counts != expected:
        env.fail(f"B's LANE_BLOCK_ERRORS0-3 rose by {counts}, expected {expected}")
    status = decode_status(await apb.read(REGISTERS["STATUS"][0]))
    lanes = await apb.read(REGISTERS["LANE_STATUS"][0])
    if status["state"] != STATE_UP or status["rx_width"] != 4 or lanes & 0xFFFF != 0x0FFF:
        env.fail(f"B is {STATE_NAMES[status['state']]} at rx x{status['rx_width']} with LANE_STATUS {lanes:#x} "
                 f"after the broken blocks")
    expect(env, "B DEGRADES", await apb.read(COUNTERS["DEGRADES"]), 0)
    apb.check()
    env.check()


# pytest entry points

MAP_TESTS = [
    "map_reset_and_access",
    "map_irq_and_counters",
    "map_restart_and_reset",
    "map_meets_at_drop",
    "map_block_errors_reversed",
]


@pytest.mark.parametrize("testcase", MAP_TESTS)
def test_register_map(testcase):
    from test_top import PAIR_SOURCES, run_top

    run_top("top_pair", "um_pair_tb", PAIR_SOURCES, testcase, test_module="test_register_map")
