"""RAM, synchronizer, reset and vote wrappers against a Python model, behavioural and macro builds."""

import os
import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from cocotb_run import run

CYCLES = 3000
SEED = 1905
WATCHDOG_US = 100

RAM_1P_WIDTH = 128
RAM_2P_WIDTH = 64
WORDS = 256
SYNC_WIDTH = 3
SYNC_RESET_VALUE = 0b101
RESET_UNITS = 3
RESET_DELAY = 2
VOTE_RESET_VALUE = 0x5A


class RamModel:
    """Masked-write memory that remembers which bits have been written."""

    def __init__(self, width):
        self.full = (1 << width) - 1
        self.data = [0] * WORDS
        self.known = [0] * WORDS

    def write(self, address, data, mask):
        self.data[address] = (self.data[address] & ~mask) | (data & mask)
        self.known[address] |= mask

    def matches(self, address, value):
        known = self.known[address]
        return (value & known) == (self.data[address] & known)


def random_mask(rng, width):
    # full, empty and random masks, so every mask path is hit
    choice = rng.random()
    if choice < 0.4:
        return (1 << width) - 1
    if choice < 0.5:
        return 0
    return rng.getrandbits(width)


async def start(dut):
    Clock(dut.clk, 10, unit="ns").start()
    for name in (
        "ram_1p_enable",
        "ram_1p_write_enable",
        "ram_2p_write_enable",
        "ram_2p_read_enable",
    ):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    dut.sync_in.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def ram_1p_random(dut):
    rng = random.Random(SEED)
    model = RamModel(RAM_1P_WIDTH)
    await start(dut)

    previous = None
    reads = 0
    checked_bits = 0
    for _ in range(CYCLES):
        enable = rng.random() < 0.8
        write = rng.random() < 0.5
        address = rng.randrange(16) if rng.random() < 0.7 else rng.randrange(WORDS)
        data = rng.getrandbits(RAM_1P_WIDTH)
        mask = random_mask(rng, RAM_1P_WIDTH)
        dut.ram_1p_enable.value = int(enable)
        dut.ram_1p_write_enable.value = int(write)
        dut.ram_1p_address.value = address
        dut.ram_1p_write_data.value = data
        dut.ram_1p_write_mask.value = mask

        await RisingEdge(dut.clk)
        await ReadOnly()
        value = int(dut.ram_1p_read_data.value)
        if enable and not write:
            assert model.matches(address, value), f"1p read of word {address}"
            reads += 1
            checked_bits += bin(model.known[address]).count("1")
        elif previous is not None:
            assert value == previous, "1p read data changed without a read"
        if enable and write:
            model.write(address, data, mask)
        previous = value
        await FallingEdge(dut.clk)

    assert reads > CYCLES // 4
    assert checked_bits > reads * RAM_1P_WIDTH // 2


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def ram_2p_random(dut):
    rng = random.Random(SEED + 1)
    model = RamModel(RAM_2P_WIDTH)
    await start(dut)

    previous = None
    collisions = 0
    for _ in range(CYCLES):
        write = rng.random() < 0.6
        read = rng.random() < 0.6
        write_address = rng.randrange(8) if rng.random() < 0.7 else rng.randrange(WORDS)
        read_address = write_address if rng.random() < 0.3 else rng.randrange(8)
        data = rng.getrandbits(RAM_2P_WIDTH)
        mask = random_mask(rng, RAM_2P_WIDTH)
        dut.ram_2p_write_enable.value = int(write)
        dut.ram_2p_write_address.value = write_address
        dut.ram_2p_write_data.value = data
        dut.ram_2p_write_mask.value = mask
        dut.ram_2p_read_enable.value = int(read)
        dut.ram_2p_read_address.value = read_address

        await RisingEdge(dut.clk)
        await ReadOnly()
        value = int(dut.ram_2p_read_data.value)
        if read:
            # a same-cycle write to the read address is not yet visible
            assert model.matches(read_address, value), f"2p read of word {read_address}"
            if write and read_address == write_address and model.known[read_address]:
                collisions += 1
        elif previous is not None:
            assert value == previous, "2p read data changed without a read"
        if write:
            model.write(write_address, data, mask)
        previous = value
        await FallingEdge(dut.clk)

    assert collisions > 50


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def sync_latency_and_reset(dut):
    rng = random.Random(SEED + 2)
    await start(dut)

    history = [SYNC_RESET_VALUE, SYNC_RESET_VALUE]
    resets = 0
    for cycle in range(CYCLES):
        reset = cycle % 700 == 350
        value = rng.getrandbits(SYNC_WIDTH)
        dut.rst_n.value = int(not reset)
        dut.sync_in.value = value

        await RisingEdge(dut.clk)
        await ReadOnly()
        if reset:
            history = [SYNC_RESET_VALUE, SYNC_RESET_VALUE]
            resets += 1
        else:
            history = [value, history[0]]
        assert int(dut.sync_out.value) == history[1], f"sync output in cycle {cycle}"
        await FallingEdge(dut.clk)

    assert resets == 4


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_tree_random(dut):
    """Every unit reset follows rst_n two cycles late, and the ports are open only when rst_n was
    high in the two cycles before this one, whatever it is now. Most low runs of rst_n are single
    cycles."""
    rng = random.Random(SEED + 3)
    await start(dut)

    history = [0] * (RESET_DELAY + 1)
    falls = 0
    for cycle in range(CYCLES):
        choice = rng.random()
        if choice < 0.05:
            rst_n = 0
        elif choice < 0.1 and history[0]:
            rst_n = 0
            falls += 1
        else:
            rst_n = 1
        dut.rst_n.value = rst_n
        history = [rst_n] + history[:RESET_DELAY]

        await ReadOnly()
        expected_units = (1 << RESET_UNITS) - 1 if history[RESET_DELAY] else 0
        assert int(dut.unit_rst_n.value) == expected_units, f"unit resets in cycle {cycle}"
        assert int(dut.ports_open.value) == int(all(history[1:])), f"ports_open in cycle {cycle}"
        if not history[RESET_DELAY]:
            assert not int(dut.ports_open.value), f"ports open in cycle {cycle} with units in reset"
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)

    assert falls > 100


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def vote_reg_upsets(dut):
    rng = random.Random(SEED + 4)
    await start(dut)
    dut.vote_load.value = 0
    dut.vote_d.value = 0
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ReadOnly()
    assert int(dut.vote_q.value) == VOTE_RESET_VALUE
    await FallingEdge(dut.clk)

    # One copy flipped at a time never shows at q, and is gone a cycle later
    expected = VOTE_RESET_VALUE
    upsets = 0
    for cycle in range(CYCLES):
        load = rng.random() < 0.3
        value = rng.getrandbits(8)
        dut.vote_load.value = int(load)
        dut.vote_d.value = value
        if rng.random() < 0.3:
            copy = rng.randrange(3)
            handle = getattr(dut.u_vote_reg, f"copy{copy}_q")
            handle.value = int(handle.value) ^ (1 << rng.randrange(8))
            upsets += 1
        await ReadOnly()
        assert int(dut.vote_q.value) == expected, f"vote in cycle {cycle}"
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        if load:
            expected = value

    assert upsets > 500


def sram_models() -> list[str]:
    pdk_root = Path(os.environ.get("PDK_ROOT", "/opt/pdk"))
    folder = pdk_root / "ihp-sg13g2" / "libs.ref" / "sg13g2_sram" / "verilog"
    names = [
        "RM_IHPSG13_1P_256x64_c2_bm_bist.v",
        "RM_IHPSG13_1P_core_behavioral_bm_bist.v",
        "RM_IHPSG13_2P_256x32_c2_bm_bist.v",
        "RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v",
    ]
    return [str(folder / name) for name in names]


LIB_RTL = [
    "lib/um_ram_1p.sv",
    "lib/um_ram_2p.sv",
    "lib/um_sync.sv",
    "lib/um_reset_tree.sv",
    "lib/um_vote_reg.sv",
]
TESTBENCH = ["dv/tests/unit/lib/um_lib_tb.sv"]


def test_lib_behavioural():
    run(name="lib_behavioural", toplevel="um_lib_tb", rtl=LIB_RTL, sources=TESTBENCH)


def test_lib_macros():
    # The PDK's own functional models check the macro tiling and pin ties
    run(
        name="lib_macros",
        toplevel="um_lib_tb",
        rtl=LIB_RTL,
        sources=TESTBENCH + sram_models() + ["syn/lint_waivers.vlt"],
        defines={"UM_SRAM_MACROS": 1, "FUNCTIONAL": 1},
    )


if __name__ == "__main__":
    pytest.main([__file__])
