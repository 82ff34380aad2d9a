"""Hold buffer release with one copy of a voted register flipped."""

import fcntl

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

from cocotb_run import build_root, run
from test_hold_buffer import started, window_order
from test_hold_ecc import GROUP_BITS, SETTLE_CYCLES, flip, held_behind_stall, row_of

SEED = 8870
FLITS = 40
UPSET_AFTER = 60
WATCHDOG_MS = 40
COPIES = 3
HOLD_SLOTS = 32

# Fields of the voted registers, lowest bit first
OUT_WRITE_SHIFT = 0
OUT_READ_SHIFT = 2
OUT_COUNT_SHIFT = 4
RELEASE_BEAT_SHIFT = 0
RELEASE_TAILED_SHIFT = 3
RELEASE_STORED_SHIFT = 4
RELEASE_ACTIVE_SHIFT = 5
WRITE_COUNT_SHIFT = 0
WRITE_ACTIVE_SHIFT = 3
SEQ_BITS = 10
TAG_SEQ_SHIFT = 0
TAG_RAM_SHIFT = TAG_SEQ_SHIFT + SEQ_BITS
TAG_FROM_WRITE_SHIFT = TAG_RAM_SHIFT + 1
TAG_LOAD_TAIL_SHIFT = TAG_FROM_WRITE_SHIFT + 1
TAG_FROM_TAIL_SHIFT = TAG_LOAD_TAIL_SHIFT + 1
TAG_PUSH_SHIFT = TAG_FROM_TAIL_SHIFT + 1
TAG_LAST_SHIFT = TAG_PUSH_SHIFT + 1
TAG_FIRST_SHIFT = TAG_LAST_SHIFT + 1


def out_queue_busy(dut):
    return int(dut.u_dut.out_count.value) != 0 and int(dut.u_dut.release_active.value)


def release_mid_flit(dut):
    return int(dut.u_dut.release_active.value) and int(dut.u_dut.release_beat.value) >= 2


def writing(dut):
    return int(dut.u_dut.write_active.value)


def seq_one_bit_from_release(dut):
    """A flit beyond a gap is being written, and its number differs from R in one bit."""
    hold = dut.u_dut
    difference = int(hold.write_active_seq.value) ^ int(hold.release_seq.value)
    slot = int(hold.release_seq.value) % HOLD_SLOTS
    return (
        int(hold.write_active.value)
        and not int(hold.release_active.value)
        and not (int(hold.slot_valid.value) >> slot) & 1
        and bin(difference).count("1") == 1
    )


def seq_to_release(dut):
    hold = dut.u_dut
    return int(hold.write_active_seq.value) ^ int(hold.release_seq.value)


def tag(dut, register, shift, width=1):
    return (int(getattr(dut.u_dut, register).value) >> shift) & ((1 << width) - 1)


def tag_seq(dut, register):
    return tag(dut, register, TAG_SEQ_SHIFT, SEQ_BITS)


def issued_mid_flit(dut):
    return int(dut.u_dut.read_flight.value) and not tag(dut, "read_issued", TAG_FIRST_SHIFT)


def issued_first(dut):
    return int(dut.u_dut.read_flight.value) and tag(dut, "read_issued", TAG_FIRST_SHIFT)


def landing_mid_flit(dut):
    return int(dut.u_dut.read_landing.value) and not tag(dut, "read_tag", TAG_LAST_SHIFT)


def landing_first(dut):
    return int(dut.u_dut.read_landing.value) and tag(dut, "read_tag", TAG_FIRST_SHIFT)


def issued_head(dut):
    return int(dut.u_dut.read_flight.value) and tag(dut, "read_issued", TAG_LOAD_TAIL_SHIFT)


def landing_from_tail(dut):
    return int(dut.u_dut.read_landing.value) and tag(dut, "read_tag", TAG_FROM_TAIL_SHIFT)


# register, bit mask, copy, and when the flip is made
UPSETS = {
    "out_write": ("u_out_queue", 1 << OUT_WRITE_SHIFT, 0, out_queue_busy),
    "out_read": ("u_out_queue", 1 << OUT_READ_SHIFT, 1, out_queue_busy),
    "out_count": ("u_out_queue", 2 << OUT_COUNT_SHIFT, 2, out_queue_busy),
    "release_beat": ("u_release_state", 1 << RELEASE_BEAT_SHIFT, 0, release_mid_flit),
    "release_stored": ("u_release_state", 1 << RELEASE_STORED_SHIFT, 1, release_mid_flit),
    "release_active": ("u_release_state", 1 << RELEASE_ACTIVE_SHIFT, 2, release_mid_flit),
    "dropping": ("u_dropping", 1, 1, release_mid_flit),
    "write_count": ("u_write_state", 2 << WRITE_COUNT_SHIFT, 0, writing),
    "write_active": ("u_write_state", 1 << WRITE_ACTIVE_SHIFT, 1, writing),
    "read_landing": ("u_read_landing", 1, 2, out_queue_busy),
    "write_active_seq": ("u_write_active_seq", seq_to_release, 0, seq_one_bit_from_release),
    "read_issued_first": ("u_read_issued", 1 << TAG_FIRST_SHIFT, 0, issued_mid_flit),
    "read_issued_load_tail": ("u_read_issued", 1 << TAG_LOAD_TAIL_SHIFT, 1, issued_head),
    "read_tag_last": ("u_read_tag", 1 << TAG_LAST_SHIFT, 2, landing_mid_flit),
    "read_tag_from_tail": ("u_read_tag", 1 << TAG_FROM_TAIL_SHIFT, 0, landing_from_tail),
}


def copy_handle(register, copy):
    return getattr(register, f"copy{copy}_q")


def copies(register):
    return [int(copy_handle(register, copy).value) for copy in range(COPIES)]


async def upset_run(dut, name):
    """Flits in a random order under backpressure, with one copy flipped once in mid-run.

    The flip is made just after a falling edge and before the checks of that cycle, so the
    release seen at the port in that cycle already carries it if the vote lets it through.
    """
    path, mask, copy, moment = UPSETS[name]
    bench = await started(dut, SEED)
    bench.ready_rate = 0.6
    bench.gap_rate = 0.2
    bench.queue = window_order(bench.rng, 0, FLITS, bench.hold_flits, bench.space)
    await bench.run(UPSET_AFTER)

    register = getattr(dut.u_dut, path)
    while True:
        await FallingEdge(dut.clk)
        bench.cycle += 1
        if moment(dut):
            break
        bench.drive()
        await ReadOnly()
        bench.check()
    if callable(mask):
        mask = mask(dut)
    handle = copy_handle(register, copy)
    handle.value = int(handle.value) ^ mask
    bench.drive()
    await ReadOnly()
    bench.check()

    await bench.drain(limit=40 * FLITS * bench.flit_beats)
    assert bench.released == list(range(FLITS)), "flits lost or out of order"
    assert len(set(copies(register))) == 1, "the flipped copy was not scrubbed"
    assert bench.empty


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def out_write_copy(dut):
    """One copy of the output queue's write pointer flips while beats wait in the queue."""
    await upset_run(dut, "out_write")


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def out_read_copy(dut):
    """One copy of the output queue's read pointer flips while beats wait in the queue."""
    await upset_run(dut, "out_read")


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def out_count_copy(dut):
    """One copy of the output queue's count flips while beats wait in the queue."""
    await upset_run(dut, "out_count")


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def release_beat_copy(dut):
    """One copy of the release beat flips in the middle of a release."""
    await upset_run(dut, "release_beat")


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def release_stored_copy(dut):
    """One copy of the flag that the released flit is stored whole flips in mid-release."""
    await upset_run(dut, "release_stored")


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def release_active_copy(dut):
    """One copy of the release's active flag drops in mid-release."""
    await upset_run(dut, "release_active")


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def dropping_copy(dut):
    """One copy of the flag that drops the release and the slots after a lost beat rises."""
    await upset_run(dut, "dropping")


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def write_count_copy(dut):
    """One copy of the write beat count jumps by two while a flit is being written."""
    await upset_run(dut, "write_count")


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def write_active_copy(dut):
    """One copy of the write's active flag drops while a flit is being written."""
    await upset_run(dut, "write_active")


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def read_landing_copy(dut):
    """One copy of the RAM read's landing flag flips while beats wait in the queue."""
    await upset_run(dut, "read_landing")


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def write_active_seq_copy(dut):
    """One copy of the number being written flips to R while R's slot is still empty."""
    await upset_run(dut, "write_active_seq")


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def read_issued_first_copy(dut):
    """One copy of a read's first mark rises while a middle beat's read is in flight."""
    await upset_run(dut, "read_issued_first")


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def read_issued_load_tail_copy(dut):
    """One copy of a head read's tail load mark drops while the read is in flight."""
    await upset_run(dut, "read_issued_load_tail")


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def read_tag_last_copy(dut):
    """One copy of a landing read's last mark rises on a beat before the last."""
    await upset_run(dut, "read_tag_last")


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def read_tag_from_tail_copy(dut):
    """One copy of the mark that a landing slot sends the tail drops."""
    await upset_run(dut, "read_tag_from_tail")


LOST_BEAT = 0
LOST_FLIT = 1
SEQ_FLIP = 1 << 2


def lost_read_in_flight(dut):
    return issued_first(dut) and tag_seq(dut, "read_issued") == LOST_FLIT


def lost_read_landing(dut):
    return int(dut.u_dut.lose.value)


async def lost_beat_upset(dut, path, copy, moment):
    """Beat 0 of flit 1 is lost in the RAM, and one copy of its read's number flips.

    R must go back to flit 1, whose slot the receive checker compares with E, and not to the
    flipped number.
    """
    bench = await held_behind_stall(dut, SEED + 1)
    mask = (1 << 2) | (1 << (GROUP_BITS - 3))
    await flip([(dut.u_dut.u_store.u_data.memory, row_of(LOST_FLIT, LOST_BEAT), mask)])
    bench.ready_rate = 1.0

    register = getattr(dut.u_dut, path)
    while True:
        await FallingEdge(dut.clk)
        bench.cycle += 1
        if moment(dut):
            break
        bench.drive()
        await ReadOnly()
        bench.check()
    handle = copy_handle(register, copy)
    handle.value = int(handle.value) ^ (SEQ_FLIP << TAG_SEQ_SHIFT)
    bench.drive()
    await ReadOnly()
    bench.check()
    await bench.run(SETTLE_CYCLES)

    assert bench.released == [0]
    assert bench.next_out == LOST_FLIT and bench.out_beat == LOST_BEAT
    assert int(dut.u_dut.lost.value)
    assert int(dut.release_seq.value) == LOST_FLIT, (
        f"R went to {int(dut.release_seq.value)} after the lost beat"
    )
    assert int(dut.slot_valid.value) == 0
    assert len(set(copies(register))) == 1, "the flipped copy was not scrubbed"


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def read_issued_seq_copy(dut):
    """One copy of the number of the read that will be lost flips while it is in flight."""
    await lost_beat_upset(dut, "u_read_issued", 2, lost_read_in_flight)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def read_tag_seq_copy(dut):
    """One copy of the landing read's number flips in the cycle its beat is found lost."""
    await lost_beat_upset(dut, "u_read_tag", 1, lost_read_landing)


# The bound checkers are left out, as in the other upset tests, so the release checks of the
# testbench are what decide
@pytest.mark.parametrize(
    "testcase",
    [
        "out_write_copy",
        "out_read_copy",
        "out_count_copy",
        "release_beat_copy",
        "release_stored_copy",
        "release_active_copy",
        "dropping_copy",
        "write_count_copy",
        "write_active_copy",
        "read_landing_copy",
        "write_active_seq_copy",
        "read_issued_first_copy",
        "read_issued_load_tail_copy",
        "read_tag_last_copy",
        "read_tag_from_tail_copy",
        "read_issued_seq_copy",
        "read_tag_seq_copy",
    ],
)
def test_hold_upset(testcase):
    # the cases share one build, so parallel workers take turns on it
    lock_path = build_root() / "hold_upset.lock"
    lock_path.parent.mkdir(parents=True, exist_ok=True)
    with open(lock_path, "w", encoding="utf-8") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        run(
            name="hold_upset",
            toplevel="um_hold_buffer_tb",
            rtl=[
                "um_pkg.sv",
                "if/um_hold_if.sv",
                "if/um_release_if.sv",
                "if/um_link_status_if.sv",
                "lib/um_secded_pkg.sv",
                "lib/um_ram_2p.sv",
                "lib/um_secded_encode.sv",
                "lib/um_secded_decode.sv",
                "lib/um_ram_2p_ecc.sv",
                "lib/um_vote_reg.sv",
                "hold/um_hold_buffer.sv",
            ],
            sources=["dv/tests/unit/hold/um_hold_buffer_tb.sv"],
            parameters={"SEQ_BITS": 10, "HOLD_FLITS": HOLD_SLOTS, "FLIT_BEATS": 8},
            plusargs=["+seq_bits=10", f"+hold_flits={HOLD_SLOTS}", "+flit_beats=8"],
            testcase=testcase,
            seed=SEED,
        )


if __name__ == "__main__":
    pytest.main([__file__])
