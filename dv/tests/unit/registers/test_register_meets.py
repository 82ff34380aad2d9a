"""Requests that meet on one counter or cause, tried on every counter and every cause."""

import cocotb
import pytest
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from cocotb_run import run
from reg_model import (
    COUNTER_EVENTS,
    EVENTS,
    LANE_BLOCK_ERRORS,
    LANE_CORRECTED,
    LANE_UNCORRECTABLE,
    LINK_EXCHANGE,
    LINK_FAILED,
    LINK_LOCK,
    LINK_RETRAIN,
    LINK_UP,
    MASK32,
    RECEIVE_DISCARDED,
    REGISTERS,
    STATUS,
    all_counter_addresses,
    counter_address,
)
from test_registers import WATCHDOG_US, complete, start, unit_files

IRQ_STATUS = 0x014
IRQ_ENABLE = 0x018
ALL_CAUSES = 0x7FF


def counter_event(address):
    """The event word that adds the largest step to the counter at `address`, and that step."""
    for lane in range(4):
        if address == LANE_CORRECTED + 4 * lane:
            return EVENTS.pack(lane_corrected=3 << (2 * lane)), 3
        if address == LANE_BLOCK_ERRORS + 4 * lane:
            return EVENTS.pack(lane_block_error=1 << lane), 1
        if address == LANE_UNCORRECTABLE + 4 * lane:
            return EVENTS.pack(lane_uncorrectable=1 << lane), 1
    if address == RECEIVE_DISCARDED:
        return EVENTS.pack(receive_discarded=7), 7
    name = COUNTER_EVENTS[(address - counter_address(0)) // 4]
    # a session end discards at most 64 retry-buffer flits
    step = 64 if name == "retry_discarded" else 1
    return EVENTS.pack(**{name: step}), step


async def before_setup(dut, harness, events=0, status=None):
    """Queue `events` and `status` for the next cycle, which the following transfer uses as its
    setup cycle, so that they reach the registers in its first access cycle."""
    await FallingEdge(dut.clk)
    await Timer(1, "ns")
    harness.events_now = [events]
    if status is not None:
        harness.status = status


async def transfer(dut, address, writing=False, data=0, strobe=0xF, prot=0):
    """One APB transfer driven by hand from the next cycle, checked for its single wait state."""
    await FallingEdge(dut.clk)
    await Timer(1, "ns")
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = int(writing)
    dut.apb_paddr.value = address
    dut.apb_pwdata.value = data
    dut.apb_pstrb.value = strobe if writing else 0
    dut.apb_pprot.value = prot
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    first_ready, cycles, value = await complete(dut)
    assert (first_ready, cycles) == (0, 2), f"0x{address:03x}: pready {first_ready} then after {cycles} cycles"
    return value


async def settle(dut, cycles=4):
    for _ in range(cycles):
        await RisingEdge(dut.clk)


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def counter_meets_every_counter(dut):
    """At each of the 33 counters, with its largest step: a read in the increment cycle returns the
    value before it, a write without strobes keeps both, and a clear leaves the step."""
    harness, apb = await start(dut, seed=31)
    for address in all_counter_addresses():
        events, step = counter_event(address)
        label = f"counter 0x{address:03x}"
        harness.events_now = [events, events]
        await settle(dut)
        assert await transfer(dut, address) == 2 * step, label

        await before_setup(dut, harness, events)
        assert await transfer(dut, address) == 2 * step, f"{label}: read in the increment cycle"
        assert await transfer(dut, address) == 3 * step, f"{label}: increment lost under a read"

        await before_setup(dut, harness, events)
        await transfer(dut, address, writing=True, data=MASK32, strobe=0)
        assert await transfer(dut, address) == 4 * step, f"{label}: write without strobes in the increment cycle"

        await before_setup(dut, harness, events)
        await transfer(dut, address, writing=True, data=0, strobe=0b0001)
        assert await transfer(dut, address) == step, f"{label}: clear in the increment cycle"

        await transfer(dut, address, writing=True, data=0)
        assert await transfer(dut, address) == 0, f"{label}: not cleared"
    harness.done()


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def counter_meets_at_saturation(dut):
    """Every counter one below all ones takes its largest step and stops at all ones, a read in that
    cycle and in a later increment cycle returns the value before it, and a clear in an increment
    cycle at all ones leaves the step."""
    harness, apb = await start(dut, seed=32)
    addresses = all_counter_addresses()
    for address in addresses:
        events, step = counter_event(address)
        label = f"counter 0x{address:03x}"

        # Preload through the counter flop, as the other saturation tests do
        index = addresses.index(address)
        await FallingEdge(dut.clk)
        dut.u_registers.g_counter[index].u_counter.value.value = MASK32 - 1
        harness.model.counters[address] = MASK32 - 1

        await before_setup(dut, harness, events)
        assert await transfer(dut, address) == MASK32 - 1, f"{label}: read in the saturating cycle"
        assert await transfer(dut, address) == MASK32, f"{label}: did not stop at all ones"

        await before_setup(dut, harness, events)
        assert await transfer(dut, address) == MASK32, f"{label}: read in an increment cycle at all ones"
        assert await transfer(dut, address) == MASK32, f"{label}: moved past all ones"

        await before_setup(dut, harness, events)
        await transfer(dut, address, writing=True, data=0)
        assert await transfer(dut, address) == step, f"{label}: clear in an increment cycle at all ones"
        await transfer(dut, address, writing=True, data=0)
    harness.done()


def cause_setups():
    """Per cause bit: the state to settle in first, and the events and state of the cycle that sets it."""
    setups = {
        0: (LINK_LOCK, 0, LINK_UP),
        1: (LINK_UP, 0, LINK_RETRAIN),
        4: (LINK_LOCK, 0, LINK_FAILED),
        5: (LINK_EXCHANGE, EVENTS.pack(session_end=1), LINK_EXCHANGE),
    }
    for bit, name in (
        (2, "retrain"),
        (3, "degrade"),
        (6, "ingress_drop"),
        (7, "flit_uncorrectable"),
        (8, "replay_escalation"),
        (9, "protocol_error"),
        (10, "hold_overflow"),
    ):
        setups[bit] = (LINK_LOCK, EVENTS.pack(**{name: 1}), LINK_LOCK)
    return setups


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def w1c_meets_every_cause(dut):
    """For each of the 11 causes, a W1C of that bit in the cycle it sets leaves it set, a W1C of
    another bit in that cycle clears only the other bit, and irq stays high throughout."""
    harness, apb = await start(dut, seed=33)
    await transfer(dut, IRQ_ENABLE, writing=True, data=ALL_CAUSES)

    for bit, (before, events, state) in sorted(cause_setups().items()):
        other = 6 if bit != 6 else 9
        label = f"cause {bit}"
        for written in (1 << bit, 1 << other):
            harness.status = STATUS.pack(state=before)
            await settle(dut)
            if written != 1 << bit:
                harness.events_now = [EVENTS.pack(ingress_drop=1) if other == 6 else EVENTS.pack(protocol_error=1)]
                await settle(dut)
            else:
                await transfer(dut, IRQ_STATUS, writing=True, data=ALL_CAUSES)
                assert await transfer(dut, IRQ_STATUS) == 0, f"{label}: causes left before the meet"

            await before_setup(dut, harness, events, STATUS.pack(state=state))
            await transfer(dut, IRQ_STATUS, writing=True, data=written)
            value = await transfer(dut, IRQ_STATUS)
            assert value >> bit & 1, f"{label}: cleared by a W1C of 0x{written:03x} in the cycle it set"
            if written != 1 << bit:
                assert not value >> other & 1, f"{label}: cause {other} not cleared in the cycle {bit} set"
            assert int(dut.irq.value) == 1, f"{label}: irq low with the cause set and enabled"
            await transfer(dut, IRQ_STATUS, writing=True, data=ALL_CAUSES)
    harness.done()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def protection_ignored(dut):
    """apb_pprot is ignored: reads and writes give the same results for all eight values."""
    harness, apb = await start(dut, seed=34)
    for prot in range(8):
        await transfer(dut, 0x030, writing=True, data=0x100 + prot, prot=prot)
        assert await transfer(dut, 0x030, prot=7 - prot) == 0x100 + prot, f"pprot {prot}"
        assert await transfer(dut, 0x000, prot=prot) == REGISTERS[0x000][2], f"pprot {prot}"
    harness.done()


MEET_TESTS = [
    "counter_meets_every_counter",
    "counter_meets_at_saturation",
    "w1c_meets_every_cause",
    "protection_ignored",
]


@pytest.mark.parametrize("testcase", MEET_TESTS)
def test_register_meets(testcase):
    run(
        name="control_registers_meets",
        toplevel="um_registers_tb",
        rtl=["um_pkg.sv", "lib/um_vote_reg.sv"] + unit_files("registers"),
        sources=[
            "dv/tests/unit/registers/um_registers_tb.sv",
            "dv/checkers/um_reset_seen.sv",
            "dv/checkers/um_registers_checker.sv",
        ],
        testcase=testcase,
        shared=True,
    )


if __name__ == "__main__":
    pytest.main([__file__])
