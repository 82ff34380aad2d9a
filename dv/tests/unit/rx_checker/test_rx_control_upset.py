"""Receive checker link control and beat stream with one copy of a voted register flipped."""

import fcntl

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

from cocotb_run import build_root, run
from rx_model import LC_ACK, LC_NAK, TYPE_PAYLOAD
from test_rx_checker import flit, started
from test_rx_state_upset import RTL, WRAPPER

SEED = 5151
WATCHDOG_MS = 40
COPIES = 3
FLITS = 12
UPSET_AFTER = 4

# Fields of the voted stream state and offered choice, lowest bit first
STREAM_WRITE_BIT = 1 << 0
STREAM_ACTIVE_BIT = 1 << 1
STREAM_SEQ_BIT = 1 << 3
LC_KIND_ACK_TO_GOBACK = 0b10
OFFERED_SLOT_SHIFT = 2
OFFERED_UNQUEUE_BIT = 1 << 7
OFFERED_NAK_BIT = 1 << 9
HISTORY_TWO_NAKS = 0b11

# Flits 4 to 6 lost in the gap case
GAP_START = 4
GAP_LENGTH = 3
GAP_FLITS = 13


def copies(register):
    return [int(getattr(register, f"copy{copy}_q").value) for copy in range(COPIES)]


async def tick_with_upset(bench, register, copy, mask, moment):
    """Tick until `moment(bench)` holds after the inputs of a cycle are set, then flip one copy.

    The flip lands before the checks of that cycle and stands until the next rising edge, so a
    register without the vote would show it at the ports in that cycle.
    """
    while True:
        await FallingEdge(bench.dut.clk)
        bench.cycle += 1
        bench.drive()
        if moment(bench):
            break
        await ReadOnly()
        bench.check()
    handle = getattr(register, f"copy{copy}_q")
    handle.value = int(handle.value) ^ mask
    await ReadOnly()
    bench.check()


async def in_order_run(dut, seed, register_path, copy, mask, moment):
    bench = await started(dut, seed)
    bench.take_rate = 1.0
    for seq in range(FLITS):
        bench.send(flit(bench, TYPE_PAYLOAD, seq))
    await bench.run(UPSET_AFTER * 8)
    register = dut.u_dut
    for name in register_path:
        register = getattr(register, name)
    await tick_with_upset(bench, register, copy, mask, moment)
    await bench.drain()
    await bench.run(40)
    assert bench.writes == list(range(FLITS)), "hold writes lost or out of order"
    assert bench.model.E == FLITS
    assert len(set(copies(register))) == 1, "the flipped copy was not scrubbed"
    return bench


async def gap_run(dut, seed, register_path, copy, mask, moment):
    """Flits 4 to 6 lost as bad flits and 7 to 12 held, then the three sent again.

    Every choice offered to the sequencer is checked against the model, so a NAK dropped,
    repeated or held back shows in the cycle after it.
    """
    bench = await started(dut, seed)
    bench.take_rate = 1.0
    for seq in range(GAP_START):
        bench.send(flit(bench, TYPE_PAYLOAD, seq))
    for _ in range(GAP_LENGTH):
        bench.send(flit(bench, TYPE_PAYLOAD, GAP_START, "unc"))
    for seq in range(GAP_START + GAP_LENGTH, GAP_FLITS):
        bench.send(flit(bench, TYPE_PAYLOAD, seq))
    register = dut.u_dut
    for name in register_path:
        register = getattr(register, name)
    await tick_with_upset(bench, register, copy, mask, moment)
    await bench.run(200)
    gap = list(range(GAP_START, GAP_START + GAP_LENGTH))
    naks = [seq for _, (kind, seq) in bench.taken_log if kind == LC_NAK]
    assert sorted(naks) == gap, f"NAKs sent {naks}"
    for seq in gap:
        bench.send(flit(bench, TYPE_PAYLOAD, seq))
    await bench.drain()
    assert bench.model.E == GAP_FLITS
    held = list(range(GAP_START + GAP_LENGTH, GAP_FLITS))
    assert bench.writes == list(range(GAP_START)) + held + gap
    assert len(set(copies(register))) == 1, "the flipped copy was not scrubbed"


def lc_select(bench):
    return bench.dut.u_dut.u_lc_select


def nak_report(bench):
    offered = int(lc_select(bench).offered.value)
    return bool(bench.reported) and offered & OFFERED_UNQUEUE_BIT


def nak_chosen_next(bench):
    """A NAK is queued and about to be chosen, with no report in this cycle."""
    checker = bench.dut.u_dut
    return (
        not bench.reported
        and int(checker.u_nak_tracker.pending.value) != 0
        and int(checker.goback_pending.value) == 0
        and int(lc_select(bench).nak_history.value) == 0
    )


def ack_reported(bench):
    return bool(bench.reported)


def ack_taken(bench):
    return bench.taken and bench.model.offer[0] == LC_ACK


def writing_beat(beat):
    def moment(bench):
        return bool(bench.expected_writes) and bench.cycle - bench.expected_writes[0][0] == beat

    return moment


def decoder_idle(bench):
    return not bench.decoder and not bench.expected_writes and bench.write_active is None


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def ack_number_copy(dut):
    """One copy of the ACK number loses bit 8 in a cycle in which the sequencer takes the ACK.

    Without the vote the far end would be told that flits 256 numbers back were received.
    """
    bench = await in_order_run(dut, SEED, ["u_lc_select", "u_seq"], 1, 1 << 8, ack_taken)
    assert all(kind == LC_ACK for _, (kind, _) in bench.taken_log)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def ack_kind_copy(dut):
    """One copy of the link-control kind turns an ACK into a go-back as the sequencer takes it."""
    bench = await in_order_run(
        dut, SEED + 1, ["u_lc_select", "u_kind"], 2, LC_KIND_ACK_TO_GOBACK, ack_taken
    )
    assert not any(kind == LC_NAK for _, (kind, _) in bench.taken_log)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def ack_report_nak_copy(dut):
    """One copy of the kept choice turns an ACK into a NAK in the cycle the ACK is reported.

    Without the vote a NAK would be counted that was never sent, and the NAK history would
    hold back the next queued NAK.
    """
    await in_order_run(
        dut, SEED + 5, ["u_lc_select", "u_offered"], 0, OFFERED_NAK_BIT, ack_reported
    )


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def nak_report_slot_copy(dut):
    """One copy of the kept choice names the next slot in the cycle a NAK is reported.

    Without the vote the reported NAK would stay queued and be sent twice, or another queued
    NAK would be dropped.
    """
    await gap_run(
        dut, SEED + 6, ["u_lc_select", "u_offered"], 1, 1 << OFFERED_SLOT_SHIFT, nak_report
    )


def nak_leaving(bench):
    return bool(bench.taken) and bench.sequencer_offer[0] == LC_NAK


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def sent_kind_copy(dut):
    """One copy of the choice kept one cycle behind turns a NAK into an ACK as its beat 0 leaves.

    Without the vote the NAK would stay queued and be sent twice.
    """
    await gap_run(
        dut, SEED + 8, ["u_lc_select", "u_sent_kind"], 0, LC_NAK ^ LC_ACK, nak_leaving
    )


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def nak_history_copy(dut):
    """One copy of the NAK history claims two NAKs just before the first queued NAK is chosen.

    Without the vote an ACK would go out in its place.
    """
    await gap_run(
        dut, SEED + 7, ["u_lc_select", "u_nak_history"], 2, HISTORY_TWO_NAKS, nak_chosen_next
    )


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def stream_write_copy(dut):
    """One copy of the stream's write flag drops at beat 3 of a flit going to the hold buffer."""
    await in_order_run(dut, SEED + 2, ["u_stream"], 0, STREAM_WRITE_BIT, writing_beat(3))


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def stream_seq_copy(dut):
    """One copy of the stream's number moves by 8 at beat 3 of a flit going to the hold buffer."""
    await in_order_run(dut, SEED + 4, ["u_stream_seq"], 2, STREAM_SEQ_BIT, writing_beat(3))


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def stream_active_copy(dut):
    """One copy of the stream's active flag rises while no flit waits in the decoder."""
    bench = await started(dut, SEED + 3)
    bench.take_rate = 1.0
    for seq in range(FLITS // 2):
        bench.send(flit(bench, TYPE_PAYLOAD, seq))
    await bench.drain()
    register = dut.u_dut.u_stream
    await tick_with_upset(bench, register, 1, STREAM_ACTIVE_BIT, decoder_idle)
    for seq in range(FLITS // 2, FLITS):
        bench.send(flit(bench, TYPE_PAYLOAD, seq))
    await bench.drain()
    assert bench.writes == list(range(FLITS)), "hold writes lost or out of order"
    assert len(set(copies(register))) == 1, "the flipped copy was not scrubbed"


# The receive checker and hold buffer without the bound checkers, in the build of the window
# case of the receive state test
@pytest.mark.parametrize(
    "testcase",
    [
        "ack_number_copy",
        "ack_kind_copy",
        "stream_write_copy",
        "stream_seq_copy",
        "stream_active_copy",
        "ack_report_nak_copy",
        "nak_report_slot_copy",
        "nak_history_copy",
        "sent_kind_copy",
    ],
)
def test_rx_control_upset(testcase):
    # the cases share one build, so parallel workers take turns on it
    lock_path = build_root() / "rx_state_upset_bare.lock"
    lock_path.parent.mkdir(parents=True, exist_ok=True)
    with open(lock_path, "w", encoding="utf-8") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        run(
            name="rx_state_upset_bare",
            toplevel="um_rx_hold_tb",
            rtl=RTL,
            sources=WRAPPER,
            testcase=testcase,
            seed=SEED,
        )


if __name__ == "__main__":
    pytest.main([__file__])
