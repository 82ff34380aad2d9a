"""Overruns of the FEC decoder's double buffer, which the bound checker's a_no_overflow must flag."""

import fcntl
import random
import re

import cocotb
import pytest
import reedsolo
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, Timer

from cocotb_run import BuildError, build_root, run

SEED = 6606
# The decoder's own unit test runs with this simulator seed. Some other seeds make the checker
# fire at time 0, before the reset is driven, because the inputs start random.
SIM_SEED = 5150
PERIOD_PS = 10000
FLITS = 10
FLIT_BYTES = 256
BEAT_BYTES = 32
BEATS = 8
CODEWORDS = 3
CODEC = reedsolo.RSCodec(2, fcr=0, prim=0x11D, generator=2)
HALVES = 2
DRAIN_CYCLES = 200
EDGE_MARK = "overrun at the edge of"
ASSERTION = "um_fec_decoder_tb.u_dut.u_checker.a_no_overflow"


def flits_for(rng, count):
    """Encoded flits, some with one byte error per codeword, with their corrected bytes.

    Flit byte k is byte k // 3 of codeword k % 3, and each codeword ends in its two check bytes.
    """
    flits = []
    for _ in range(count):
        raw = bytearray(FLIT_BYTES)
        for codeword in range(CODEWORDS):
            length = len(range(codeword, FLIT_BYTES, CODEWORDS))
            message = bytes(rng.getrandbits(8) for _ in range(length - 2))
            raw[codeword::CODEWORDS] = CODEC.encode(message)
        corrected = bytes(raw)
        for codeword in range(CODEWORDS):
            if rng.random() < 0.4:
                raw[rng.randrange(codeword, FLIT_BYTES, CODEWORDS)] ^= rng.randrange(1, 256)
        for codeword in range(CODEWORDS):
            _, decoded, _ = CODEC.decode(bytes(raw[codeword::CODEWORDS]))
            assert bytes(decoded) == corrected[codeword::CODEWORDS]
        flits.append((bytes(raw), corrected))
    return flits


def beat_of(flit_bytes, index):
    chunk = flit_bytes[BEAT_BYTES * index : BEAT_BYTES * (index + 1)]
    return int.from_bytes(chunk, "little")


async def overrun_run(dut, pace, sink, late_at=None):
    """Send FLITS flits back to back at one beat per `pace` cycles into a sink that waits.

    The decoder has no input ready, so its two halves must be emptied in time: a buffered beat
    has to be taken at the latest in the cycle the beat two flits behind it arrives. The lazy
    sink takes each beat exactly then. With `late_at` (flit, beat) it misses that one take,
    and the stalled sink takes nothing. Returns the time in ps of the first overrun edge, or
    None when the input kept the rule.
    """
    flits = flits_for(random.Random(SEED + pace), FLITS)
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    dut.in_data.value = 0
    dut.in_first.value = 0
    dut.in_last.value = 0
    dut.beat_ready.value = 0
    dut.rx_width.value = {1: 3, 2: 2, 4: 1}[pace]
    dut.rx_lane.value = 0b11100100
    # reset before the first edge, because the state starts random
    await Timer(1, unit="ns")
    Clock(dut.clk, PERIOD_PS, unit="ps").start()
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    written = 0  # input beats driven, over all flits
    taken = 0  # corrected beats taken, over all flits
    overrun_edge = None
    overrun_cycle = 0
    cycle = 0
    while True:
        await FallingEdge(dut.clk)
        cycle += 1
        if overrun_edge is not None:
            # the assertion stops the simulation at that edge, so these cycles only run without it
            if cycle > overrun_cycle + 20:
                return overrun_edge
            dut.in_valid.value = 0
            dut.beat_ready.value = 0
            continue

        # this cycle's input beat, if any
        write = None
        if written < FLITS * BEATS and cycle % pace == 0:
            write = written
        draining = written == FLITS * BEATS

        # sink
        valid = int(dut.beat_valid.value)
        forced = write is not None and write - HALVES * BEATS == taken
        if forced:
            assert valid, f"beat {taken} is due for rewrite but not offered (cycle {cycle})"
        if sink == "stalled":
            ready = False
        elif sink == "lazy":
            ready = draining or (forced and divmod(taken, BEATS) != late_at)
        else:
            raise ValueError(sink)
        take = bool(ready and valid)
        dut.beat_ready.value = int(ready)
        if take:
            flit, beat = divmod(taken, BEATS)
            assert int(dut.beat_first.value) == (beat == 0), f"beat_first on {flit}.{beat}"
            assert int(dut.beat_last.value) == (beat == BEATS - 1), f"beat_last on {flit}.{beat}"
            assert int(dut.beat_data.value) == beat_of(flits[flit][1], beat), (
                f"corrected beat {beat} of flit {flit}"
            )
            taken += 1

        # input
        if write is not None:
            flit, beat = divmod(write, BEATS)
            dut.in_valid.value = 1
            dut.in_data.value = beat_of(flits[flit][0], beat)
            dut.in_first.value = int(beat == 0)
            dut.in_last.value = int(beat == BEATS - 1)
            written += 1
            if write - HALVES * BEATS >= taken:
                overrun_edge = round(get_sim_time(unit="ps")) + PERIOD_PS // 2
                overrun_cycle = cycle
                dut._log.info(f"{EDGE_MARK} {overrun_edge} ps, flit {flit} beat {beat}")
        else:
            dut.in_valid.value = 0
            dut.in_first.value = 0
            dut.in_last.value = 0

        if taken == FLITS * BEATS:
            await FallingEdge(dut.clk)
            dut.beat_ready.value = 0
            assert not int(dut.beat_valid.value), "a corrected beat is left over"
            return None
        assert cycle < FLITS * BEATS * pace + DRAIN_CYCLES, f"{taken} beats taken"


@cocotb.test()
async def lazy_sink_at_limit_x4(dut):
    assert await overrun_run(dut, 1, "lazy") is None


@cocotb.test()
async def lazy_sink_at_limit_x1(dut):
    assert await overrun_run(dut, 4, "lazy") is None


@cocotb.test()
async def late_take_x4(dut):
    assert await overrun_run(dut, 1, "lazy", late_at=(5, 3)) is not None


@cocotb.test()
async def late_take_x1(dut):
    assert await overrun_run(dut, 4, "lazy", late_at=(3, 7)) is not None


@cocotb.test()
async def stalled_sink_x4(dut):
    assert await overrun_run(dut, 1, "stalled") is not None


RTL = [
    "um_pkg.sv",
    "if/um_rx_beat_if.sv",
    "if/um_fec_rx_if.sv",
    "if/um_link_status_if.sv",
    "lib/um_vote_reg.sv",
    "fec_decoder/um_gf_log.sv",
    "fec_decoder/um_rs_syndrome.sv",
    "fec_decoder/um_rs_locator.sv",
    "fec_decoder/um_fec_flit_buffer.sv",
    "fec_decoder/um_fec_decoder.sv",
]
TESTBENCH = [
    "dv/tests/unit/fec_decoder/um_fec_decoder_tb.sv",
    "dv/checkers/um_reset_seen.sv",
    "dv/checkers/um_fec_decoder_checker.sv",
]


def run_locked(testcase):
    # the cases share one build, so parallel workers take turns on it
    lock_path = build_root() / "fec_decoder_overflow.lock"
    lock_path.parent.mkdir(parents=True, exist_ok=True)
    with open(lock_path, "w", encoding="utf-8") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        run(name="fec_decoder_overflow", toplevel="um_fec_decoder_tb", rtl=RTL,
            sources=TESTBENCH, testcase=testcase, seed=SIM_SEED)


@pytest.mark.parametrize("testcase", ["lazy_sink_at_limit_x4", "lazy_sink_at_limit_x1"])
def test_fec_decoder_overflow_within_limit(testcase):
    run_locked(testcase)


@pytest.mark.parametrize("testcase", ["late_take_x4", "late_take_x1", "stalled_sink_x4"])
def test_fec_decoder_overflow_fires(testcase, capfd):
    # The simulation must stop on a_no_overflow at the overrun edge and on nothing earlier.
    # A build error is never taken for the assertion.
    try:
        run_locked(testcase)
    except BuildError:
        raise
    except (RuntimeError, SystemExit):
        pass
    else:
        pytest.fail(f"{testcase}: the overrun ran to its end, a_no_overflow did not fire")
    output = capfd.readouterr()
    text = output.out + output.err
    marks = re.findall(rf"{EDGE_MARK} (\d+) ps", text)
    assert len(marks) == 1, f"{testcase}: no overrun edge reported by the testbench"
    failures = re.findall(r"\[(\d+)\] %Error: (\S+): Assertion failed in (\S+):", text)
    assert failures, f"{testcase}: the simulation failed, but on no assertion"
    time, _, name = failures[0]
    assert name == ASSERTION, f"{testcase}: {name} failed first, not a_no_overflow"
    assert int(time) == int(marks[0]), (
        f"{testcase}: a_no_overflow at {time} ps, the overrun edge is at {marks[0]} ps"
    )


if __name__ == "__main__":
    pytest.main([__file__])
