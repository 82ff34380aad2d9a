"""Hold buffer store with bits of held flits flipped in its RAM."""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import Timer

from cocotb_run import run
from test_hold_buffer import started

# The receive-side case drives the receive checker's own testbench and reuses its traffic
RX_CHECKER_TESTS = Path(__file__).resolve().parent.parent / "rx_checker"
if str(RX_CHECKER_TESTS) not in sys.path:
    sys.path.insert(0, str(RX_CHECKER_TESTS))

from rx_model import TYPE_PAYLOAD  # noqa: E402
from test_rx_checker import flit  # noqa: E402
from test_rx_state_upset import GAP_SEQ, HELD_SEQ, RECEIVE_STATE, RTL, hold_behind_gap  # noqa: E402

SEED = 8890
WATCHDOG_MS = 40
HOLD_SLOTS = 32
FLIT_BEATS = 8
GROUP_BITS = 64
CHECK_BITS = 8
SETTLE_CYCLES = 120


def row_of(seq, beat):
    return (seq % HOLD_SLOTS) * FLIT_BEATS + beat


async def flip(flips):
    """Flip bits of RAM rows from the testbench between two clock edges, and read them back."""
    expected = []
    for array, row, mask in flips:
        value = int(array[row].value) ^ mask
        array[row].value = value
        expected.append((array, row, value))
    await Timer(1, unit="ns")
    for array, row, value in expected:
        assert int(array[row].value) == value, f"the flip of row {row} did not reach the RAM"


async def held_behind_stall(dut, seed):
    """Flits 0 to 2 written while the output is stalled, so 1 and 2 wait in their slots."""
    bench = await started(dut, seed)
    bench.ready_rate = 0.0
    bench.queue = [0, 1, 2]
    await bench.run(3 * FLIT_BEATS + 10)
    assert not bench.queue and bench.writing is None
    assert int(dut.slot_valid.value) == 0b110
    # leave the read-only phase, so the flips land before the next clock edge
    await Timer(1, unit="ns")
    return bench


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def single_bits_corrected(dut):
    """One bit flipped in each of six stored beats, four data groups and two check bytes.

    Each beat holds one error in its group, so every beat must leave with the data written.
    """
    bench = await held_behind_stall(dut, SEED)
    store = dut.u_dut.u_store
    data = store.u_data.memory
    check = store.u_check.memory
    flips = [(data, row_of(1, 2 * group), 1 << (group * GROUP_BITS + 5 * group + 1))
             for group in range(4)]
    flips += [(check, row_of(2, 0), 1 << 3), (check, row_of(2, 7), 1 << (3 * CHECK_BITS + 7))]
    await flip(flips)
    bench.ready_rate = 1.0
    await bench.drain()
    assert bench.released == [0, 1, 2]
    assert not int(dut.u_dut.lost.value)
    assert bench.empty


async def lost_beat(dut, beat, group, stop_at):
    """Two bits of one group flipped in a beat of flit 1, which waits behind flit 0.

    Flit 1 leaves up to the beat before stop_at. Its last beat is read ahead of beat 0, so a
    loss there stops it before its first beat.
    """
    bench = await held_behind_stall(dut, SEED + beat)
    base = group * GROUP_BITS
    mask = (1 << (base + 2)) | (1 << (base + 61))
    await flip([(dut.u_dut.u_store.u_data.memory, row_of(1, beat), mask)])
    bench.ready_rate = 1.0
    await bench.run(SETTLE_CYCLES)

    # Flit 0 whole, flit 1 up to the lost beat and nothing after it
    assert bench.released == [0]
    assert bench.next_out == 1 and bench.out_beat == stop_at, (
        f"flit {bench.next_out} stopped at beat {bench.out_beat}, expected 1 at {stop_at}"
    )
    assert not int(dut.release_valid.value)

    # The state that the receive checker compares: R at flit 1 and no slot held
    assert int(dut.u_dut.lost.value)
    assert int(dut.release_seq.value) == 1
    assert int(dut.slot_valid.value) == 0
    assert not int(dut.u_dut.release_active.value)
    assert int(dut.empty.value)

    # A session restart clears the loss and numbering starts again at zero
    bench.flits = {}
    bench.next_out = 0
    bench.out_beat = 0
    bench.commands[bench.cycle + 1] = "restart"
    await bench.run(2)
    assert not int(dut.u_dut.lost.value)
    assert int(dut.release_seq.value) == 0
    bench.released = []
    bench.queue = [1, 0, 2]
    await bench.drain()
    assert bench.released == [0, 1, 2]


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def double_first_beat(dut):
    """Two bits of group 0 in beat 0, so the release stops before flit 1 starts."""
    await lost_beat(dut, 0, 0, stop_at=0)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def double_middle_beat(dut):
    """Two bits of group 2 in beat 3."""
    await lost_beat(dut, 3, 2, stop_at=3)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def double_last_beat(dut):
    """Two bits of group 3 in beat 7, read first, so flit 1 stops before its beat 0."""
    await lost_beat(dut, 7, 3, stop_at=0)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def double_raises_receive_state(dut):
    """The receive checker and the hold buffer together, flit 4 held behind lost flit 3.

    Two bits of beat 0 of flit 4 flip in the RAM. The replayed flit 3 closes the gap and is
    released, and flit 4 must then stop at its first beat with RECEIVE_STATE raised.
    """
    bench = await hold_behind_gap(dut)
    await Timer(1, unit="ns")
    await flip([(dut.u_hold.u_store.u_data.memory, row_of(HELD_SEQ, 0), 0b11 << 40)])
    bench.send(flit(bench, TYPE_PAYLOAD, GAP_SEQ))
    beats = 0
    for _ in range(SETTLE_CYCLES):
        await bench.run(1)
        beats += int(dut.release_valid.value)
    assert int(dut.expected_seq.value) == HELD_SEQ + 1, "flit 3 did not close the gap"
    assert beats == FLIT_BEATS, f"{beats} beats released, expected flit 3 alone"
    assert int(dut.hold_release_seq.value) == HELD_SEQ
    assert int(dut.fatal.value) == RECEIVE_STATE, "the lost flit was not reported"


HOLD_RTL = [
    "um_pkg.sv",
    "lib/um_secded_pkg.sv",
    "if/um_hold_if.sv",
    "if/um_release_if.sv",
    "if/um_link_status_if.sv",
    "lib/um_ram_2p.sv",
    "lib/um_secded_encode.sv",
    "lib/um_secded_decode.sv",
    "lib/um_ram_2p_ecc.sv",
    "lib/um_vote_reg.sv",
    "hold/um_hold_buffer.sv",
]
CHECKERS = ["dv/checkers/um_reset_seen.sv", "dv/checkers/um_hold_buffer_checker.sv"]


def run_hold(name, sources, testcase):
    run(
        name=name,
        toplevel="um_hold_buffer_tb",
        rtl=HOLD_RTL,
        sources=["dv/tests/unit/hold/um_hold_buffer_tb.sv"] + sources,
        parameters={"SEQ_BITS": 10, "HOLD_FLITS": HOLD_SLOTS, "FLIT_BEATS": FLIT_BEATS},
        plusargs=["+seq_bits=10", f"+hold_flits={HOLD_SLOTS}", f"+flit_beats={FLIT_BEATS}"],
        testcase=testcase,
        seed=SEED,
        shared=True,
    )


# The bound checkers are left out, as in the other upset tests, because a release that stops
# in mid-flit breaks their output framing after the restart
@pytest.mark.parametrize(
    "testcase",
    ["single_bits_corrected", "double_first_beat", "double_middle_beat", "double_last_beat"],
)
def test_hold_ecc(testcase):
    run_hold("hold_ecc", [], testcase)


# A loss at beat 0, or at beat 7 read ahead of it, leaves the output framing whole, so these
# cases keep the checkers and run their assertions on the loss and the restart. The beat 7 case
# moves R back to a flit it had already passed.
@pytest.mark.parametrize("testcase", ["double_first_beat", "double_last_beat"])
def test_hold_ecc_checked(testcase):
    run_hold("hold_ecc_checked", CHECKERS, testcase)


def test_hold_ecc_receive_state():
    run(
        name="hold_ecc_receive",
        toplevel="um_rx_hold_tb",
        rtl=RTL,
        sources=["dv/tests/unit/rx_checker/um_rx_hold_tb.sv"],
        testcase="double_raises_receive_state",
        seed=SEED,
    )


if __name__ == "__main__":
    pytest.main([__file__])
