"""Upsets in the receive message buffer RAM under traffic."""

import fcntl

import cocotb
import pytest

import unpacker_model as um
from cocotb_run import build_root, run
from test_credit_upset import SEED, SETTLE_CYCLES, UPSET_CYCLE
from test_unpacker import RTL, WATCHDOG_US, Bench, sizes_for

# RAM layout: a word holds rows 2k and 2k+1 of one class, and each row is four 64-bit groups
# with 8 check bits each. The metadata slice holds per row 4 bits and their 8 check bits.
ROW_BITS = 256
GROUP_BITS = 64
CHECK_BITS = 8
GROUPS_PER_ROW = 4
META_BITS = 4
META_ROW_BITS = META_BITS + CHECK_BITS
WORD_ADDRESS_BITS = 6
POINTER_BITS = 8
POINTER_MODULO = 1 << POINTER_BITS
ROWS_PER_CLASS = 128

SLOW_CLASS = 2
FLIP_INTERVAL = 20
FLIP_KINDS = ["data", "check", "meta", "meta_check"]
FATAL_WAIT = 400
AFTER_FATAL_CYCLES = 1500


class RamBench(Bench):
    """Counts the rows each class takes and reaches into the buffer's RAM arrays."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed, pause_chance=0.08, switch_chance=0.15)
        self.rows_taken = [0] * um.CLASSES
        self.buffer = dut.u_unpacker.u_buffer
        self.arrays = {
            "data": self.buffer.u_ram.u_data.memory,
            "check": self.buffer.u_ram.u_check.memory,
            "meta": self.buffer.u_meta_ram.memory,
        }

    def take_outputs(self, taken):
        for msg_class in range(um.CLASSES):
            self.rows_taken[msg_class] += (taken >> msg_class) & 1
        super().take_outputs(taken)

    def pointer(self, name, msg_class):
        value = int(getattr(self.buffer, name).value)
        return (value >> (POINTER_BITS * msg_class)) & (POINTER_MODULO - 1)

    def waiting_row(self, msg_class, ahead):
        """The committed row `ahead` rows past the read pointer, which no read has fetched
        yet, as (word address, half, rows of the class before it since reset)."""
        read = self.pointer("read_pointer", msg_class)
        committed = self.pointer("committed_end", msg_class)
        if (committed - read) % POINTER_MODULO <= ahead:
            return None
        row = (read + ahead) % POINTER_MODULO
        taken = self.rows_taken[msg_class]
        number = taken + (row - taken) % POINTER_MODULO
        address = (msg_class << WORD_ADDRESS_BITS) | ((row % ROWS_PER_CLASS) >> 1)
        return address, row & 1, number

    def flip(self, array, address, bits):
        handle = self.arrays[array][address]
        word = int(handle.value)
        for bit in bits:
            word ^= 1 << bit
        handle.value = word


def upset_bits(kind, half, group, offsets):
    """Array and bit positions of the given offsets in one group (or metadata field) of a row."""
    if kind == "data":
        base = half * ROW_BITS + group * GROUP_BITS
        return "data", [base + offset for offset in offsets]
    if kind == "check":
        base = (half * GROUPS_PER_ROW + group) * CHECK_BITS
        return "check", [base + offset for offset in offsets]
    if kind == "meta":
        return "meta", [half * META_ROW_BITS + offset for offset in offsets]
    # check bits of the row's metadata
    return "meta", [half * META_ROW_BITS + META_BITS + offset for offset in offsets]


def start_traffic(bench):
    for msg_class in range(um.CLASSES):
        bench.queue_messages(msg_class, sizes_for(bench.rng, 40), abort_chance=0.05)
    bench.valid_chance = 0.9
    bench.ready_chance = [0.9, 0.6, 0.3, 1.0]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def single_flips_corrected(dut):
    """One bit flipped in each of many committed rows, in data, check bits and metadata.

    Every row is read once after its flip, and every stream must still come out whole with no
    fatal error.
    """
    bench = RamBench(dut, SEED + 11)
    await bench.start()
    start_traffic(bench)
    rng = bench.rng
    flipped = [set() for _ in range(um.CLASSES)]
    flips = {kind: 0 for kind in FLIP_KINDS}
    await bench.run(UPSET_CYCLE // 3)
    turn = 0
    while not bench.transmitter.idle() or bench.beats:
        await bench.run(FLIP_INTERVAL)
        msg_class = turn % um.CLASSES
        kind = FLIP_KINDS[sum(flips.values()) % len(FLIP_KINDS)]
        turn += 1
        waiting = bench.waiting_row(msg_class, rng.randint(1, 3))
        if waiting is None:
            continue
        address, half, number = waiting
        if number in flipped[msg_class]:
            continue
        flipped[msg_class].add(number)
        width = {"data": GROUP_BITS, "check": CHECK_BITS, "meta": META_BITS}.get(kind, CHECK_BITS)
        array, bits = upset_bits(kind, half, rng.randrange(GROUPS_PER_ROW), [rng.randrange(width)])
        bench.flip(array, address, bits)
        flips[kind] += 1
    await bench.drain(40000)
    await bench.run(SETTLE_CYCLES)
    bench.check_streams()
    assert bench.fatal == 0, f"fatal {bench.fatal:#x}"
    dut._log.info("single flips per kind: %s", flips)
    assert all(count >= 3 for count in flips.values()), flips


async def double_flip_case(dut, kind):
    """Two bits flipped in one group of a committed row of the slow class.

    The unpacker must raise RECEIVE_STATE, and the class's output must deliver exactly the rows
    before the flipped one, so that the message holding it never reaches its last beat. Every
    message that does come out must match the model. A session end does not release the row.
    """
    bench = RamBench(dut, SEED + 12)
    await bench.start()
    start_traffic(bench)
    await bench.run(UPSET_CYCLE)
    waiting = None
    for _ in range(FATAL_WAIT):
        await bench.step()
        waiting = bench.waiting_row(SLOW_CLASS, 2)
        if waiting is not None:
            break
    assert waiting is not None, "no committed row waiting in the slow class"
    assert bench.fatal == 0, "fault before the upset"
    address, half, number = waiting
    offsets = [5, 41] if kind == "data" else [1, 6]
    array, bits = upset_bits(kind, half, 2, offsets)
    bench.flip(array, address, bits)

    reached = await bench.run(FATAL_WAIT, until=lambda: bench.fatal != 0)
    assert reached, "no fatal error after the double flip"
    assert bench.fatal == um.RECEIVE_STATE, f"fatal {bench.fatal:#x}"

    # Every class drains what it can
    bench.ready_chance = [1.0] * um.CLASSES
    await bench.run(AFTER_FATAL_CYCLES)
    assert bench.rows_taken[SLOW_CLASS] == number, (bench.rows_taken[SLOW_CLASS], number)
    assert (int(dut.m_tvalid.value) >> SLOW_CLASS) & 1 == 0, "the poisoned row is offered"
    for msg_class in range(um.CLASSES):
        received = bench.received[msg_class]
        assert received == bench.decoder.delivered[msg_class][: len(received)], msg_class

    await bench.session_end()
    assert bench.fatal == um.RECEIVE_STATE, f"fatal {bench.fatal:#x} after the session end"
    assert bench.rows_taken[SLOW_CLASS] == number


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def double_flip_data(dut):
    await double_flip_case(dut, "data")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def double_flip_meta(dut):
    await double_flip_case(dut, "meta")


# Same build as the other upset tests, without the bound checker
SOURCES = ["dv/tests/unit/unpacker/um_msg_unpacker_tb.sv"]
CASES = ["single_flips_corrected", "double_flip_data", "double_flip_meta"]


@pytest.mark.parametrize("testcase", CASES)
def test_ram_upset(testcase):
    lock_path = build_root() / "unpacker_upset.lock"
    lock_path.parent.mkdir(parents=True, exist_ok=True)
    with open(lock_path, "w", encoding="utf-8") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        run(
            name="unpacker_upset",
            toplevel="um_msg_unpacker_tb",
            rtl=RTL,
            sources=SOURCES,
            testcase=testcase,
            build_args=["-Wno-fatal"],
        )


if __name__ == "__main__":
    pytest.main([__file__])
