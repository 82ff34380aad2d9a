"""ECC RAM wrappers with upsets planted in the stored words, against a syndrome-table model."""

import fcntl
import itertools
import os
import random
import re
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from cocotb_run import BuildError, build_root, run
from secded_model import CHECK_BITS, CODE_BITS, DATA_BITS, Secded

SEED = 7213
CYCLES = 4000
WATCHDOG_US = 400
WORDS = 256
CODE = Secded()
# A mask case runs alone, because its assertion ends the simulation
MASK_CASE = (getattr(cocotb, "plusargs", None) or {}).get("mask_case")


class Shape:
    """One RAM wrapper shape: its ports in the testbench and its storage in either build."""

    def __init__(self, dut, kind, width):
        self.dut = dut
        self.kind = kind
        self.width = width
        self.groups = width // DATA_BITS
        self.macros = cocotb.plusargs.get("macros") == "1"
        # data and check slices of the macros: 256x32 two-port, 256x64 single-port
        self.slice_width = 32 if kind == "2p" else 64
        self.instances = [getattr(dut, f"u_ram_{kind}_{stage}") for stage in (0, 1)]

    def port(self, name, stage=None):
        suffix = "" if stage is None else f"_{stage}"
        return getattr(self.dut, f"ram_{self.kind}_{name}{suffix}")

    def _arrays(self, instance, store):
        ram = getattr(instance, store)
        if not self.macros:
            return [ram.memory]
        if self.kind == "2p":
            core, array = "i_SRAM_2P_behavioral_bm_bist", "mem_arr"
        else:
            core, array = "i_SRAM_1P_behavioral_bm_bist", "memory"
        width = self.width if store == "u_data" else self.check_store_width()
        return [
            getattr(getattr(ram.g_macros.g_slice[index].u_macro, core), array)
            for index in range(width // self.slice_width)
        ]

    def check_store_width(self):
        bits = self.groups * CHECK_BITS
        return -(-bits // self.slice_width) * self.slice_width

    def read_word(self, instance, store, address):
        if not self.macros:
            return int(self._arrays(instance, store)[0][address].value)
        value = 0
        for index, array in enumerate(self._arrays(instance, store)):
            value |= int(array[address].value) << (index * self.slice_width)
        return value

    def flip(self, store, address, flips):
        """Toggles the bits set in `flips` of one stored word in both stage instances."""
        for instance in self.instances:
            arrays = self._arrays(instance, store)
            if not self.macros:
                handle = arrays[0][address]
                handle.value = int(handle.value) ^ flips
                continue
            slice_mask = (1 << self.slice_width) - 1
            for index, array in enumerate(arrays):
                part = (flips >> (index * self.slice_width)) & slice_mask
                if part:
                    handle = array[address]
                    handle.value = int(handle.value) ^ part


class Bench:
    """Drives one shape, keeps a mirror of its stored words and checks both read stages."""

    def __init__(self, dut, kind, width, seed):
        self.shape = Shape(dut, kind, width)
        self.rng = random.Random(seed)
        self.kind = kind
        self.groups = self.shape.groups
        # written data per group, and the stored data and check bits with their upsets
        self.truth = [[None] * self.groups for _ in range(WORDS)]
        self.stored = [[None] * self.groups for _ in range(WORDS)]
        self.expected = {0: [], 1: []}
        self.previous = {0: None, 1: None}
        self.cycle = 0
        self.counts = {"reads": 0, "single": 0, "double": 0, "clean": 0}

    def idle(self):
        if self.kind == "2p":
            self.shape.port("write_enable").value = 0
            self.shape.port("read_enable").value = 0
        else:
            self.shape.port("enable").value = 0
            self.shape.port("write_enable").value = 0

    def plant(self, address, group, positions, pending):
        """Flips stored code positions (0-63 data, 64-71 check) of one group in the mirror and adds
        them to `pending`, the bits to toggle per stored word."""
        data, check = self.stored[address][group]
        for position in positions:
            if position < DATA_BITS:
                data ^= 1 << position
                key, bit = ("u_data", address), group * DATA_BITS + position
            else:
                check ^= 1 << (position - DATA_BITS)
                key, bit = ("u_check", address), group * CHECK_BITS + position - DATA_BITS
            pending[key] = pending.get(key, 0) ^ (1 << bit)
        self.stored[address][group] = (data, check)

    def upsets(self, address, group):
        data, check = self.stored[address][group]
        truth = self.truth[address][group]
        return bin(data ^ truth).count("1") + bin(check ^ CODE.encode(truth)).count("1")

    def expect_read(self, address):
        """The model's reading of every written group, from the mirror before this cycle's write."""
        groups = []
        for group in range(self.groups):
            if self.truth[address][group] is None:
                groups.append(None)
                continue
            data, check = self.stored[address][group]
            out, single, double = CODE.decode(data, check)
            # the model itself must agree with the planted count
            upsets = self.upsets(address, group)
            truth = self.truth[address][group]
            if upsets == 0:
                assert out == truth and not single and not double
            elif upsets == 1:
                assert out == truth and single and not double
            else:
                assert double and not single
            key = ("clean", "single", "double")[upsets]
            self.counts[key] += 1
            groups.append((out, single, double))
        for stage in (0, 1):
            self.expected[stage].append((self.cycle + 1 + stage, address, groups))
        self.counts["reads"] += 1

    def apply_write(self, address, data, mask):
        for group in range(self.groups):
            if (mask >> (group * DATA_BITS)) & 1:
                value = (data >> (group * DATA_BITS)) & ((1 << DATA_BITS) - 1)
                self.truth[address][group] = value
                self.stored[address][group] = (value, CODE.encode(value))

    def check_outputs(self):
        for stage in (0, 1):
            data = int(self.shape.port("read_data", stage).value)
            corrected = int(self.shape.port("corrected", stage).value)
            uncorrectable = int(self.shape.port("uncorrectable", stage).value)
            queue = self.expected[stage]
            if queue and queue[0][0] == self.cycle:
                _, address, groups = queue.pop(0)
                for group, expect in enumerate(groups):
                    if expect is None:
                        continue
                    out, single, double = expect
                    seen = (data >> (group * DATA_BITS)) & ((1 << DATA_BITS) - 1)
                    where = f"stage {stage} word {address} group {group} cycle {self.cycle}"
                    assert seen == out, f"{where}: data {seen:016x}, model {out:016x}"
                    assert (corrected >> group) & 1 == single, f"{where}: corrected flag"
                    assert (uncorrectable >> group) & 1 == double, f"{where}: uncorrectable flag"
                self.previous[stage] = (data, corrected, uncorrectable)
            elif self.previous[stage] is not None:
                assert (data, corrected, uncorrectable) == self.previous[stage], (
                    f"stage {stage} output changed without a read, cycle {self.cycle}"
                )

    async def step(self, write=None, read=None, flips=()):
        """One cycle: plant `flips` (address, group, positions), then issue the write and the read.

        On the single-port shape a read and a write never share a cycle.
        """
        # A word's upsets go in with one write, since a write lands only at the end of the step
        pending = {}
        for address, group, positions in flips:
            self.plant(address, group, positions, pending)
        for (store, address), bits in pending.items():
            self.shape.flip(store, address, bits)
        if self.kind == "2p":
            self.shape.port("write_enable").value = int(write is not None)
            self.shape.port("read_enable").value = int(read is not None)
            if write is not None:
                self.shape.port("write_address").value = write[0]
                self.shape.port("write_data").value = write[1]
                self.shape.port("write_mask").value = write[2]
            if read is not None:
                self.shape.port("read_address").value = read
                self.expect_read(read)
        else:
            assert write is None or read is None
            self.shape.port("enable").value = int(write is not None or read is not None)
            self.shape.port("write_enable").value = int(write is not None)
            if write is not None:
                self.shape.port("address").value = write[0]
                self.shape.port("write_data").value = write[1]
                self.shape.port("write_mask").value = write[2]
            if read is not None:
                self.shape.port("address").value = read
                self.expect_read(read)
        if write is not None:
            self.apply_write(*write)

        await RisingEdge(self.shape.dut.clk)
        self.cycle += 1
        await ReadOnly()
        self.check_outputs()
        await FallingEdge(self.shape.dut.clk)

    async def drain(self):
        self.idle()
        for _ in range(3):
            await self.step()
        assert not self.expected[0] and not self.expected[1]

    def random_mask(self):
        # whole groups only, with every group and no group both common
        choice = self.rng.random()
        if choice < 0.3:
            pattern = (1 << self.groups) - 1
        elif choice < 0.35:
            pattern = 0
        else:
            pattern = self.rng.getrandbits(self.groups)
        mask = 0
        for group in range(self.groups):
            if (pattern >> group) & 1:
                mask |= ((1 << DATA_BITS) - 1) << (group * DATA_BITS)
        return mask

    def check_encoder(self, address):
        """Stored check bits of every written, unflipped group against the model's encoder."""
        for instance in self.shape.instances:
            stored = self.shape.read_word(instance, "u_check", address)
            for group in range(self.groups):
                if self.truth[address][group] is None or self.upsets(address, group):
                    continue
                seen = (stored >> (group * CHECK_BITS)) & ((1 << CHECK_BITS) - 1)
                expected = CODE.encode(self.truth[address][group])
                assert seen == expected, f"check bits of word {address} group {group}"


async def start(dut):
    # The mask check has no reset to wait for, so the enables are low before the first edge
    for name in (
        "ram_2p_write_enable",
        "ram_2p_read_enable",
        "ram_1p_enable",
        "ram_1p_write_enable",
    ):
        getattr(dut, name).value = 0
    await Timer(1, unit="ns")
    Clock(dut.clk, 10, unit="ns").start()
    for _ in range(2):
        await FallingEdge(dut.clk)


def widths(dut):
    return len(dut.ram_2p_write_data), len(dut.ram_1p_write_data)


async def random_upsets(dut, kind, seed):
    width_2p, width_1p = widths(dut)
    bench = Bench(dut, kind, width_2p if kind == "2p" else width_1p, seed)
    rng = bench.rng
    planted = 0
    for _ in range(CYCLES):
        hot = rng.randrange(16)
        write = None
        read = None
        if rng.random() < 0.5:
            address = hot if rng.random() < 0.8 else rng.randrange(WORDS)
            write = (address, rng.getrandbits(bench.shape.width), bench.random_mask())
        if rng.random() < 0.6 and (kind == "2p" or write is None):
            read = write[0] if write is not None and rng.random() < 0.3 else rng.randrange(16)

        # one or two upsets in a clean written group, sometimes in two groups of one word
        flips = []
        if rng.random() < 0.25:
            address = rng.randrange(16)
            groups = [
                g
                for g in range(bench.groups)
                if bench.truth[address][g] is not None and bench.upsets(address, g) == 0
            ]
            for group in rng.sample(groups, min(len(groups), rng.choice((1, 1, 2)))):
                flips.append((address, group, rng.sample(range(CODE_BITS), rng.choice((1, 2)))))
                planted += 1
        if rng.random() < 0.05:
            bench.check_encoder(rng.randrange(16))
        await bench.step(write=write, read=read, flips=flips)
    await bench.drain()

    counts = bench.counts
    dut._log.info(f"{kind}: {counts}, {planted} upsets planted")
    assert counts["single"] > 200 and counts["double"] > 200 and counts["clean"] > 1000


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=MASK_CASE is not None)
async def ram_2p_random_upsets(dut):
    await start(dut)
    await random_upsets(dut, "2p", SEED)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=MASK_CASE is not None)
async def ram_1p_random_upsets(dut):
    await start(dut)
    await random_upsets(dut, "1p", SEED + 1)


async def every_position(dut, kind, seed):
    """Every single position and every pair of positions, in every group of one word."""
    width_2p, width_1p = widths(dut)
    bench = Bench(dut, kind, width_2p if kind == "2p" else width_1p, seed)
    full = (1 << bench.shape.width) - 1
    address = 0x5A
    patterns = [[position] for position in range(CODE_BITS)]
    patterns += [list(pair) for pair in itertools.combinations(range(CODE_BITS), 2)]
    for positions in patterns:
        await bench.step(write=(address, bench.rng.getrandbits(bench.shape.width), full))
        flips = [(address, group, positions) for group in range(bench.groups)]
        await bench.step(read=address, flips=flips)
    await bench.drain()
    assert bench.counts["single"] == CODE_BITS * bench.groups
    assert bench.counts["double"] == len(patterns[CODE_BITS:]) * bench.groups


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=MASK_CASE is not None)
async def ram_2p_every_position(dut):
    await start(dut)
    await every_position(dut, "2p", SEED + 2)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=MASK_CASE is not None)
async def ram_1p_every_position(dut):
    await start(dut)
    await every_position(dut, "1p", SEED + 3)


EDGE_MARK = "partial group write at"


async def partial_group_write(dut, kind):
    """Writes one group with half its mask bits set, which the bound checker must reject."""
    width_2p, width_1p = widths(dut)
    bench = Bench(dut, kind, width_2p if kind == "2p" else width_1p, SEED + 4)
    full = (1 << bench.shape.width) - 1
    await bench.step(write=(3, 0, full))
    if kind == "2p":
        dut.ram_2p_write_enable.value = 1
        dut.ram_2p_write_mask.value = 0xFFFFFFFF << DATA_BITS
    else:
        dut.ram_1p_enable.value = 1
        dut.ram_1p_write_enable.value = 1
        dut.ram_1p_write_mask.value = 0xFFFFFFFF << DATA_BITS
    await RisingEdge(dut.clk)
    # the time of the edge at which the checker samples the write
    dut._log.info(f"{EDGE_MARK} {round(get_sim_time(unit='ps'))} ps")
    await FallingEdge(dut.clk)
    bench.idle()
    for _ in range(4):
        await FallingEdge(dut.clk)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=MASK_CASE != "2p")
async def ram_2p_partial_group_write(dut):
    await start(dut)
    await partial_group_write(dut, "2p")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us", skip=MASK_CASE != "1p")
async def ram_1p_partial_group_write(dut):
    await start(dut)
    await partial_group_write(dut, "1p")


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


ECC_RTL = [
    "lib/um_secded_pkg.sv",
    "lib/um_secded_encode.sv",
    "lib/um_secded_decode.sv",
    "lib/um_ram_1p.sv",
    "lib/um_ram_2p.sv",
    "lib/um_ram_1p_ecc.sv",
    "lib/um_ram_2p_ecc.sv",
]
TESTBENCH = ["dv/checkers/um_ram_ecc_checker.sv", "dv/tests/unit/lib/um_ram_ecc_tb.sv"]
def run_behavioural(plusargs=()):
    # the mask cases share the build, so parallel workers take turns on it
    lock_path = build_root() / "ram_ecc_behavioural.lock"
    lock_path.parent.mkdir(parents=True, exist_ok=True)
    with open(lock_path, "w", encoding="utf-8") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        run(
            name="ram_ecc_behavioural",
            toplevel="um_ram_ecc_tb",
            rtl=ECC_RTL,
            sources=TESTBENCH,
            plusargs=list(plusargs),
        )


def test_ram_ecc_behavioural():
    run_behavioural()


@pytest.mark.parametrize("kind", ["2p", "1p"])
def test_ram_ecc_partial_group_write(kind, capfd):
    # The simulation must stop on a_mask_uniform at the write's edge. A build error is never
    # taken for the assertion.
    try:
        run_behavioural([f"+mask_case={kind}"])
    except BuildError:
        raise
    except (RuntimeError, SystemExit):
        pass
    else:
        pytest.fail(f"{kind}: the partial group write ran to its end, a_mask_uniform did not fire")
    output = capfd.readouterr()
    text = output.out + output.err
    marks = re.findall(rf"{EDGE_MARK} (\d+) ps", text)
    assert len(marks) == 1, f"{kind}: no write edge reported by the testbench"
    failures = re.findall(r"\[(\d+)\] %Error: (\S+): Assertion failed in (\S+):", text)
    assert failures, f"{kind}: the simulation failed, but on no assertion"
    time, _, name = failures[0]
    assert re.fullmatch(rf"um_ram_ecc_tb\.u_ram_{kind}_[01]\.u_checker\.a_mask_uniform", name), (
        f"{kind}: {name} failed first, not a_mask_uniform"
    )
    assert int(time) == int(marks[0]), (
        f"{kind}: a_mask_uniform at {time} ps, the write at {marks[0]} ps"
    )


def test_ram_ecc_macros():
    # Upsets go into the PDK models' own arrays
    run(
        name="ram_ecc_macros",
        toplevel="um_ram_ecc_tb",
        rtl=ECC_RTL,
        sources=TESTBENCH + sram_models() + ["syn/lint_waivers.vlt"],
        defines={"UM_SRAM_MACROS": 1, "FUNCTIONAL": 1},
        plusargs=["+macros=1"],
    )


if __name__ == "__main__":
    pytest.main([__file__])
