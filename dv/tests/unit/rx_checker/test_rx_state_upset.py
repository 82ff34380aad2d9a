"""Receive state cross-check: an upset on either side of the checker and hold buffer is reported."""

import fcntl

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from cocotb_run import build_root, run
from rx_model import HALF, LC_ACK, SEQ_SPACE, TYPE_PAYLOAD, dist
from test_rx_checker import flit, started

SEED = 4242
RECEIVE_STATE = 1 << 5
GAP_SEQ = 3
HELD_SEQ = 4
SETTLE_CYCLES = 60
RESULT_CYCLES = 80
HOLD_SLOTS = 32
IN_ORDER_FLITS = 8
JUDGED_SEQ = 5
WATCH_CYCLES = 120


async def hold_behind_gap(dut):
    """Flits 0 to 2 in order, 3 lost as a bad flit and 4 held behind the gap."""
    bench = await started(dut, SEED)
    bench.fault_allowed = True
    for seq in range(GAP_SEQ):
        bench.send(flit(bench, TYPE_PAYLOAD, seq))
    bench.send(flit(bench, TYPE_PAYLOAD, GAP_SEQ, "unc"))
    bench.send(flit(bench, TYPE_PAYLOAD, HELD_SEQ))
    await bench.run(SETTLE_CYCLES)
    assert int(dut.expected_seq.value) == GAP_SEQ
    assert int(dut.hold_release_seq.value) == GAP_SEQ
    assert int(dut.hold_slot_valid.value) == 1 << HELD_SEQ
    assert int(dut.fatal.value) == 0, "fault before the upset"
    return bench


async def upset(action):
    # just after the falling edge, so the value stands for exactly one clock edge
    await Timer(1, unit="ns")
    action()


@cocotb.test()
async def held_slot_cleared(dut):
    """The hold buffer loses the valid bit of held flit 4.

    Flit 3 then arrives, E moves to 5 and 4 is acknowledged, but the hold buffer would wait at
    R = 4 for ever. The receive checker must report it as a fatal error.
    """
    bench = await hold_behind_gap(dut)
    slots = dut.u_hold.slot_valid_q
    await upset(lambda: setattr(slots, "value", int(slots.value) & ~(1 << HELD_SEQ)))
    bench.send(flit(bench, TYPE_PAYLOAD, GAP_SEQ))
    await bench.run(RESULT_CYCLES)
    assert int(dut.expected_seq.value) == HELD_SEQ + 1, "flit 3 did not close the gap"
    assert int(dut.hold_release_seq.value) == HELD_SEQ, "the hold buffer moved past the lost slot"
    assert int(dut.fatal.value) == RECEIVE_STATE, "the lost slot was not reported"


@cocotb.test()
async def release_number_flipped(dut):
    """Bit 9 of R flips in the hold buffer, which puts R half the sequence space away from E."""
    await hold_behind_gap(dut)
    release = dut.u_hold.release_seq
    await upset(lambda: setattr(release, "value", int(release.value) ^ 0x200))
    for _ in range(4):
        await Timer(10, unit="ns")
    assert int(dut.fatal.value) == RECEIVE_STATE, "R beyond the window was not reported"


@cocotb.test()
async def held_mark_set(dut):
    """The receive checker marks flit 7 held although it never arrived.

    E would later jump over 7 and acknowledge it. The marked slot is empty in the hold buffer,
    so the receive checker must report it.
    """
    bench = await hold_behind_gap(dut)
    held = dut.u_dut.u_verdict.held
    await upset(lambda: setattr(held, "value", int(held.value) | 1 << 7))
    await bench.run(4)
    assert int(dut.fatal.value) == RECEIVE_STATE, "the false held mark was not reported"


async def judge_with_held_mark(bench, seq):
    """Runs until flit `seq` is judged in order and sets the held mark of `seq + 1` on the design
    and the model in that cycle, so E moves over a flit that has not arrived."""
    dut = bench.dut
    while not (bench.cycle + 1 in bench.v1 and bench.v1[bench.cycle + 1][0].seq == seq):
        await bench.tick()
    assert bench.model.E == seq and not bench.model.held, "setup: the flit is not judged in order"
    missing = (seq + 1) % SEQ_SPACE
    await FallingEdge(dut.clk)
    bench.cycle += 1
    bench.drive()
    held = dut.u_dut.u_verdict.held
    held.value = int(held.value) | 1 << (missing % HOLD_SLOTS)
    bench.model.held.add(missing)
    await ReadOnly()
    assert int(dut.u_dut.u_verdict.advance.value) == 2, "setup: the held mark did not reach the advance of E"
    bench.check()
    return missing


@cocotb.test()
async def held_mark_at_judge(dut):
    """The held mark of flit 6 is set in the cycle in which flit 5 is judged, at x4, x2 and x1.

    E moves to 7 over flit 6, which has not arrived. RECEIVE_STATE must rise in the next cycle,
    and no offer may acknowledge flit 6 in any cycle after, because the sequencer can place an
    offer into beat 0 at every slot phase and the far end would free a flit the hold buffer never
    receives. The offers follow the model, which keeps its offer while RECEIVE_STATE is raised.
    """
    for width in (4, 2, 1):
        bench = await started(dut, SEED + width, width=width, clock=width == 4)
        bench.fault_allowed = True
        bench.take_rate = 1.0
        for seq in range(IN_ORDER_FLITS):
            bench.send(flit(bench, TYPE_PAYLOAD, seq))
        missing = await judge_with_held_mark(bench, JUDGED_SEQ)
        upset_at = bench.cycle

        acknowledged = []
        fault_at = None
        for _ in range(WATCH_CYCLES):
            await bench.tick()
            if fault_at is None and int(dut.fatal.value) == RECEIVE_STATE:
                fault_at = bench.cycle
            kind, seq = int(dut.tx_lc_kind.value), int(dut.tx_lc_seq.value)
            if kind == LC_ACK and dist(seq, missing) < HALF:
                acknowledged.append((bench.cycle - upset_at, seq))
        dut._log.info(f"x{width}: RECEIVE_STATE {fault_at - upset_at if fault_at else None} cycles after the upset")
        assert fault_at == upset_at + 1, f"x{width}: RECEIVE_STATE not raised in the cycle after the upset"
        assert int(dut.expected_seq.value) == IN_ORDER_FLITS, "the flits after the missing one did not arrive"
        assert not acknowledged, (
            f"x{width}: the missing flit {missing} acknowledged (cycle after the upset, number): {acknowledged}"
        )
        assert int(dut.hold_release_seq.value) == missing, "the hold buffer moved past the missing flit"


@cocotb.test()
async def no_upset(dut):
    """The same traffic with no upset closes the gap, releases both flits and reports nothing."""
    bench = await hold_behind_gap(dut)
    bench.fault_allowed = False
    bench.send(flit(bench, TYPE_PAYLOAD, GAP_SEQ))
    await bench.run(RESULT_CYCLES)
    assert int(dut.expected_seq.value) == HELD_SEQ + 1
    assert int(dut.hold_release_seq.value) == HELD_SEQ + 1
    assert int(dut.hold_slot_valid.value) == 0
    assert int(dut.fatal.value) == 0


RTL = [
    "um_pkg.sv",
    "if/um_fec_rx_if.sv",
    "if/um_hold_if.sv",
    "if/um_release_if.sv",
    "if/um_rx_lc_if.sv",
    "if/um_tx_lc_if.sv",
    "if/um_rx_status_if.sv",
    "if/um_link_status_if.sv",
    "lib/um_secded_pkg.sv",
    "lib/um_ram_2p.sv",
    "lib/um_secded_encode.sv",
    "lib/um_secded_decode.sv",
    "lib/um_ram_2p_ecc.sv",
    "lib/um_vote_reg.sv",
    "rx_checker/um_rx_crc_table_pkg.sv",
    "rx_checker/um_rx_check_pkg.sv",
    "rx_checker/um_rx_crc.sv",
    "rx_checker/um_crc_fixup.sv",
    "rx_checker/um_nak_tracker.sv",
    "rx_checker/um_lc_select.sv",
    "rx_checker/um_rx_verdict.sv",
    "rx_checker/um_rx_state_check.sv",
    "rx_checker/um_rx_checker.sv",
    "hold/um_hold_buffer.sv",
]
WRAPPER = ["dv/tests/unit/rx_checker/um_rx_hold_tb.sv"]
CHECKERS = [
    "dv/checkers/um_reset_seen.sv",
    "dv/checkers/um_rx_checker_checker.sv",
    "dv/checkers/um_hold_buffer_checker.sv",
]


def run_case(name, sources, testcase):
    # the cases share one build, so parallel workers take turns on it
    lock_path = build_root() / f"{name}.lock"
    lock_path.parent.mkdir(parents=True, exist_ok=True)
    with open(lock_path, "w", encoding="utf-8") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        run(
            name=name,
            toplevel="um_rx_hold_tb",
            rtl=RTL,
            sources=sources,
            testcase=testcase,
            seed=SEED,
        )


# Each case runs alone, because a failed assertion stops the simulation and would take the
# cases after it down too
@pytest.mark.parametrize("testcase", ["held_slot_cleared", "held_mark_set", "held_mark_at_judge", "no_upset"])
def test_rx_state_upset(testcase):
    run_case("rx_state_upset", WRAPPER + CHECKERS, testcase)


# The bound checkers assert the same window order and would stop the run at the edge of this
# upset, before the design's own check can be seen, so this case runs without them
def test_rx_state_upset_window():
    run_case("rx_state_upset_bare", WRAPPER, "release_number_flipped")


if __name__ == "__main__":
    pytest.main([__file__])
