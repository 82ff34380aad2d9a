"""Single upsets of the unpacker's data and the fields that travel with it, under traffic."""

import fcntl

import cocotb
import pytest

import unpacker_model as um
from cocotb_run import build_root, run
from test_credit_upset import SEED, SETTLE_CYCLES, UPSET_CYCLE, copy_handle
from test_ram_upset import RamBench, start_traffic, upset_bits
from test_unpacker import RTL, WATCHDOG_US, Bench, sizes_for

WAIT_CYCLES = 400
FATAL_WAIT = 200
AFTER_FATAL_CYCLES = 1500

# Widths of the packed fields, from um_unpack_pkg
DWORD_BITS = 32
DWORD_PARITY_BITS = 2
ROW_DWORDS = 8
ROW_BITS = 256
ROW_PARITY_BITS = 16
META_BITS = 4
BEAT_BITS = 256
CLASS_BITS = 2
FIFO_DEPTH = 4

# dword_t: parity above 32 data bits
CHECKED_DWORD_BITS = DWORD_BITS + DWORD_PARITY_BITS

# word_write_t from the last field up
WRITE_FIELD_PARITY = 0
WRITE_DATA_PARITY = WRITE_FIELD_PARITY + 1
WRITE_DATA = WRITE_DATA_PARITY + 2 * ROW_PARITY_BITS
WRITE_FLIT_TAG = WRITE_DATA + 2 * ROW_BITS
WRITE_COMMIT_POINTER = WRITE_FLIT_TAG + 2
WRITE_COMMIT = WRITE_COMMIT_POINTER + 8
WRITE_META = WRITE_COMMIT + 1
WRITE_MASK = WRITE_META + 2 * META_BITS
WRITE_WORD = WRITE_MASK + 2
WRITE_CLASS = WRITE_WORD + 6
WRITE_BITS = WRITE_CLASS + CLASS_BITS

# Read stage: the data RAM's words and check bits in its wrapper, and the metadata slice's used
# bits, each row's 4 metadata bits below their 8 check bits
GROUP_BITS = 64
GROUPS_PER_ROW = 4
CHECK_BITS = 8
META_ROW_BITS = META_BITS + CHECK_BITS

# coded_row_t of the output FIFO rows, from the last field up
OUTPUT_CHECK = 0
OUTPUT_DATA = OUTPUT_CHECK + GROUPS_PER_ROW * CHECK_BITS
OUTPUT_META_CHECK = OUTPUT_DATA + ROW_BITS
OUTPUT_META = OUTPUT_META_CHECK + 4
OUTPUT_ROW_BITS = OUTPUT_META + META_BITS
# state_t of an output FIFO: stage valid, count (3 bits), head (2 bits)
OUTPUT_COUNT = 1
OUTPUT_HEAD = 4

SLOW_CLASS = 2


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def toggle(handle, bit):
    handle.value = int(handle.value) ^ (1 << bit)


class ParityBench(Bench):
    def __init__(self, dut, seed):
        super().__init__(dut, seed, pause_chance=0.08, switch_chance=0.15)
        self.unpacker = dut.u_unpacker

    def check_prefixes(self):
        """Every message and partial message delivered so far is a prefix of the model's."""
        for msg_class in range(um.CLASSES):
            received = self.received[msg_class]
            expected = self.decoder.delivered[msg_class]
            assert received == expected[: len(received)], f"class {msg_class} stream differs"
            partial = self.partial[msg_class]
            if partial:
                assert len(expected) > len(received), f"class {msg_class} extra message"
                following = expected[len(received)]
                assert partial == following[: len(partial)], f"class {msg_class} partial differs"


# Where each flip lands. Each returns False when the cycle does not suit it yet.


def flip_beat_fifo(bench, kind):
    """Head beat of the FIFO, window dword 7 (flit dword 8b + 5), while beats 1 to 6 are walked."""
    walker = bench.unpacker.u_walker
    if int(walker.beat_valid.value) == 0 or not 1 <= int(walker.beat_index.value) <= 6:
        return False
    entry = walker.u_beat_fifo.storage[int(walker.u_beat_fifo.read_index.value)]
    group = 14
    bit = group * 16 + 5 if kind == "data" else BEAT_BITS + group
    toggle(entry, bit)
    return True


def waiting_piece(walker):
    """First slot of a valid piece in the walker's output register."""
    if int(walker.out_valid.value) == 0:
        return None
    for name in ("out_piece_a", "out_piece_b"):
        # piece_t: valid, class, first slot, length, close
        piece = int(getattr(walker, name).value)
        if (piece >> 11) & 1:
            return field(piece, 6, 3)
    return None


def flip_window(bench, kind):
    walker = bench.unpacker.u_walker
    slot = waiting_piece(walker)
    if slot is None:
        return False
    if kind == "data":
        toggle(walker.out_window, slot * DWORD_BITS + 9)
    else:
        toggle(walker.out_window_parity, slot * DWORD_PARITY_BITS)
    return True


def flip_staging(bench, kind):
    """Slot 0 of the current row of an open message that has written a dword into it."""
    router = bench.unpacker.u_router
    # position_t per class: open, start row, row, fill (1 + 8 + 8 + 3 bits)
    for msg_class in range(um.CLASSES):
        handle = copy_handle(bench.dut, "u_router.g_position[{c}].u_position", msg_class, 0)
        position = int(handle.value)
        fill = field(position, 0, 3)
        row = field(position, 3, 8)
        is_open = field(position, 19, 1)
        if not is_open or fill == 0:
            continue
        half = row & 1
        base = ((msg_class * 2 + half) * ROW_DWORDS + 0) * CHECKED_DWORD_BITS
        bit = base + 3 if kind == "data" else base + DWORD_BITS
        toggle(router.staging, bit)
        return True
    return False


def flip_write_queue(bench, kind):
    buffer = bench.unpacker.u_buffer
    if int(buffer.write_valid.value) == 0:
        return False
    entry = buffer.u_write_queue.storage[int(buffer.u_write_queue.read_index.value)]
    assert len(entry.value) == WRITE_BITS, "word_write_t layout changed"
    value = int(entry.value)
    mask = field(value, WRITE_MASK, 2)
    half = 1 if mask == 2 else 0
    bit = {
        "data": WRITE_DATA + half * ROW_BITS + 77,
        "data_parity": WRITE_DATA_PARITY + half * ROW_PARITY_BITS + 4,
        "word": WRITE_WORD,
        "commit_pointer": WRITE_COMMIT_POINTER + 1,
        "field_parity": WRITE_FIELD_PARITY,
    }[kind]
    toggle(entry, bit)
    return True


def landing_half(buffer):
    # fetch_t: valid, class, two, slot
    landing = int(buffer.landing.value)
    if not (landing >> 5) & 1:
        return None
    two = (landing >> 2) & 1
    slot = field(landing, 0, 2)
    return 0 if two else slot & 1


def flip_read_stage(bench, kind):
    """One bit of the landing row's words in the read stage, ahead of the decode."""
    buffer = bench.unpacker.u_buffer
    half = landing_half(buffer)
    if half is None:
        return False
    ram = buffer.u_ram
    if kind == "data":
        handle, bit = ram.decode_data, half * ROW_BITS + 2 * GROUP_BITS + 19
    elif kind == "check":
        handle, bit = ram.decode_check, (half * GROUPS_PER_ROW + 3) * CHECK_BITS + 5
    elif kind == "meta":
        handle, bit = buffer.meta_stage, half * META_ROW_BITS + 2
    else:
        handle, bit = buffer.meta_stage, half * META_ROW_BITS + META_BITS + 6
    toggle(handle, bit)
    return True


def flip_output_row(bench, kind):
    """Head row of the slow class's output FIFO while it waits behind the row offered."""
    fifo = bench.unpacker.u_buffer.g_egress[SLOW_CLASS].u_fifo
    state = int(fifo.state.value)
    if field(state, OUTPUT_COUNT, 3) == 0:
        return False
    entry = fifo.storage[field(state, OUTPUT_HEAD, 2)]
    assert len(entry.value) == OUTPUT_ROW_BITS, "coded_row_t layout changed"
    bit = {
        "data": OUTPUT_DATA + 130,
        "meta": OUTPUT_META + 1,
        "check": OUTPUT_CHECK + 2 * CHECK_BITS + 5,
        "meta_check": OUTPUT_META_CHECK + 2,
    }[kind]
    toggle(entry, bit)
    return True


# Where to flip, which bit, and whether the unpacker must stop
CASES = {
    "beat_fifo_data": (flip_beat_fifo, "data", True),
    "beat_fifo_parity": (flip_beat_fifo, "parity", True),
    "window_data": (flip_window, "data", True),
    "window_parity": (flip_window, "parity", True),
    "staging_data": (flip_staging, "data", True),
    "staging_parity": (flip_staging, "parity", True),
    "write_queue_data": (flip_write_queue, "data", True),
    "write_queue_word": (flip_write_queue, "word", True),
    "write_queue_commit_pointer": (flip_write_queue, "commit_pointer", True),
    "write_queue_data_parity": (flip_write_queue, "data_parity", True),
    "write_queue_field_parity": (flip_write_queue, "field_parity", True),
    "read_stage_data": (flip_read_stage, "data", False),
    "read_stage_check": (flip_read_stage, "check", False),
    "read_stage_meta": (flip_read_stage, "meta", False),
    "read_stage_meta_check": (flip_read_stage, "meta_check", False),
    "output_row_data": (flip_output_row, "data", False),
    "output_row_meta": (flip_output_row, "meta", False),
    "output_row_check": (flip_output_row, "check", False),
    "output_row_meta_check": (flip_output_row, "meta_check", False),
}


async def parity_case(dut, name):
    """Random traffic on all classes, one bit flipped in mid-traffic.

    A flipped data, field or parity bit on the write side must stop the unpacker with
    RECEIVE_STATE alone, and every beat delivered before and after must match the model's
    stream. A bit flipped in the read stage, ahead of the decode, or in an output FIFO row must
    be corrected and change nothing.
    """
    flip_at, kind, stops = CASES[name]
    bench = ParityBench(dut, SEED + 31)
    await bench.start()
    for msg_class in range(um.CLASSES):
        bench.queue_messages(msg_class, sizes_for(bench.rng, 40))
    bench.valid_chance = 0.9
    bench.ready_chance = [0.9, 0.6, 0.5, 1.0]
    await bench.run(UPSET_CYCLE)
    assert bench.fatal == 0, "fault before the upset"
    assert any(bench.received), "no traffic before the upset"
    flipped = False
    for _ in range(WAIT_CYCLES):
        flipped = flip_at(bench, kind)
        if flipped:
            break
        await bench.step()
    assert flipped, f"no cycle for the flip within {WAIT_CYCLES} cycles"

    if not stops:
        await bench.drain(40000)
        await bench.run(SETTLE_CYCLES)
        bench.check_streams()
        assert bench.fatal == 0, f"fatal {bench.fatal:#x}"
        return

    reached = await bench.run(FATAL_WAIT, until=lambda: bench.fatal != 0)
    assert reached, "no fatal error after the flip"
    assert bench.fatal == um.RECEIVE_STATE, f"fatal {bench.fatal:#x}"
    bench.decoder.block_cause(um.RECEIVE_STATE)
    bench.ready_chance = [1.0] * um.CLASSES
    bench.stall_until = [0] * um.CLASSES
    await bench.run(AFTER_FATAL_CYCLES)
    bench.check_prefixes()
    assert bench.fatal == um.RECEIVE_STATE, f"fatal {bench.fatal:#x}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def parity_poisoned_row_upset(dut):
    """A poisoned row with one more bit flipped in each group's check bits in the output FIFO.

    Two bits flipped in one group of a committed row of the slow class poison it. Once it sits
    at the head of the class's FIFO, one check bit of each of its four groups is flipped. Every
    group stays uncorrectable, so the row must still not be offered, and the class must deliver
    exactly the rows before it.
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
    slot = (bench.pointer("read_pointer", SLOW_CLASS) + 2) % FIFO_DEPTH
    array, bits = upset_bits("data", half, 1, [9, 50])
    bench.flip(array, address, bits)

    fifo = dut.u_unpacker.u_buffer.g_egress[SLOW_CLASS].u_fifo
    reached = await bench.run(FATAL_WAIT, until=lambda: int(fifo.head_fault.value) == 1)
    assert reached, "the poisoned row never reached the head"
    assert bench.fatal == um.RECEIVE_STATE, f"fatal {bench.fatal:#x}"
    assert field(int(fifo.state.value), OUTPUT_HEAD, 2) == slot
    # One write for all four flips, because a write lands only at the end of the step
    entry = fifo.storage[slot]
    value = int(entry.value)
    for group in range(GROUPS_PER_ROW):
        value ^= 1 << (OUTPUT_CHECK + group * CHECK_BITS + group + 1)
    entry.value = value

    bench.ready_chance = [1.0] * um.CLASSES
    await bench.run(AFTER_FATAL_CYCLES)
    assert bench.rows_taken[SLOW_CLASS] == number, (bench.rows_taken[SLOW_CLASS], number)
    assert (int(dut.m_tvalid.value) >> SLOW_CLASS) & 1 == 0, "the poisoned row is offered"
    assert bench.fatal == um.RECEIVE_STATE, f"fatal {bench.fatal:#x}"
    for msg_class in range(um.CLASSES):
        received = bench.received[msg_class]
        assert received == bench.decoder.delivered[msg_class][: len(received)], msg_class


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def parity_read_stage_double(dut):
    """A row with one bit flipped in the RAM and one more in the same group in the read stage.

    One bit of a committed row of the slow class is flipped in the RAM, and when the row lands a
    second bit of the same group is flipped in the read stage. The decode must see a double
    error and poison the row, which must never be offered, and the class must deliver exactly
    the rows before it.
    """
    bench = RamBench(dut, SEED + 13)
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
    slot = (bench.pointer("read_pointer", SLOW_CLASS) + 2) % FIFO_DEPTH
    array, bits = upset_bits("data", half, 1, [9])
    bench.flip(array, address, bits)

    buffer = dut.u_unpacker.u_buffer

    def row_landing():
        # fetch_t: valid, class, two, slot
        landing = int(buffer.landing.value)
        if not (landing >> 5) & 1 or field(landing, 3, 2) != SLOW_CLASS:
            return False
        first = field(landing, 0, 2)
        return first == slot or ((landing >> 2) & 1 and (first + 1) % FIFO_DEPTH == slot)

    # Rows fetched before the flip can share the row's slot, and they have landed two cycles on
    await bench.run(2)
    reached = await bench.run(FATAL_WAIT, until=row_landing)
    assert reached, "the row never landed"
    assert bench.fatal == 0, "fault before the second flip"
    toggle(buffer.u_ram.decode_data, half * ROW_BITS + GROUP_BITS + 50)

    reached = await bench.run(FATAL_WAIT, until=lambda: bench.fatal != 0)
    assert reached, "no fatal error after the second flip"
    assert bench.fatal == um.RECEIVE_STATE, f"fatal {bench.fatal:#x}"
    bench.ready_chance = [1.0] * um.CLASSES
    await bench.run(AFTER_FATAL_CYCLES)
    assert bench.rows_taken[SLOW_CLASS] == number, (bench.rows_taken[SLOW_CLASS], number)
    assert (int(dut.m_tvalid.value) >> SLOW_CLASS) & 1 == 0, "the poisoned row is offered"
    assert bench.fatal == um.RECEIVE_STATE, f"fatal {bench.fatal:#x}"
    for msg_class in range(um.CLASSES):
        received = bench.received[msg_class]
        assert received == bench.decoder.delivered[msg_class][: len(received)], msg_class


def make_test(name):
    async def parity_test(dut):
        await parity_case(dut, name)

    parity_test.__name__ = f"parity_{name}"
    parity_test.__qualname__ = parity_test.__name__
    parity_test.__doc__ = parity_case.__doc__
    return cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")(parity_test)


for _name in CASES:
    globals()[f"parity_{_name}"] = make_test(_name)

# Same build as the other upset tests, without the bound checker, which asserts that no word
# write fails its parity
SOURCES = ["dv/tests/unit/unpacker/um_msg_unpacker_tb.sv"]
TESTCASES = [f"parity_{name}" for name in CASES] + [
    "parity_poisoned_row_upset",
    "parity_read_stage_double",
]


@pytest.mark.parametrize("testcase", TESTCASES)
def test_data_parity(testcase):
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
