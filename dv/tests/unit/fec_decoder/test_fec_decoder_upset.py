"""FEC decoder recovery from an upset in its write count, its halves or its read state."""

import fcntl
import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

import fec_model as model
from cocotb_run import build_root, run

SEED = 7331
RESULT_LATENCY = 3
DRAIN_CYCLES = 60
LAST_BEAT = model.BEATS - 1


def random_flit(rng):
    flit = model.encode(bytes(rng.getrandbits(8) for _ in range(model.FLIT_BYTES - 6)))
    for codeword in range(model.CODEWORDS):
        if rng.random() < 0.5:
            position = rng.randrange(codeword, model.FLIT_BYTES, model.CODEWORDS)
            flit[position] ^= rng.randrange(1, 256)
    return bytes(flit)


def beat_of(flit, index):
    chunk = flit[model.BEAT_BYTES * index : model.BEAT_BYTES * (index + 1)]
    return int.from_bytes(chunk, "little")


def field(value, index, width):
    return (value >> (width * index)) & ((1 << width) - 1)


async def start(dut):
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    dut.in_data.value = 0
    dut.in_first.value = 0
    dut.in_last.value = 0
    dut.beat_ready.value = 1
    dut.rx_width.value = 3
    dut.rx_lane.value = 0b11100100
    await Timer(1, unit="ns")
    Clock(dut.clk, 10, unit="ns").start()
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def stream(dut, flits, gap, upset_cycle, upset, stall=()):
    """Send `flits` at x4 with `gap` idle cycles between them into a sink that is ready except
    in the `stall` cycles.

    `upset` runs just after the falling edge of cycle `upset_cycle`, so what it writes into a
    register stands for exactly one clock edge. Returns the results and the corrected flits, both
    in the order they came out.
    """
    schedule = []
    for index in range(len(flits)):
        schedule += [(index, beat) for beat in range(model.BEATS)] + [None] * gap
    results = []
    delivered = []
    beats = []
    for cycle in range(len(schedule) + DRAIN_CYCLES):
        await FallingEdge(dut.clk)
        slot = schedule[cycle] if cycle < len(schedule) else None
        if slot is None:
            dut.in_valid.value = 0
            dut.in_first.value = 0
            dut.in_last.value = 0
        else:
            index, beat = slot
            dut.in_valid.value = 1
            dut.in_data.value = beat_of(flits[index], beat)
            dut.in_first.value = int(beat == 0)
            dut.in_last.value = int(beat == LAST_BEAT)
        dut.beat_ready.value = int(cycle not in stall)
        if cycle == upset_cycle:
            await Timer(1, unit="ns")
            upset(dut)
        await ReadOnly()
        if int(dut.result_valid.value):
            results.append(
                {
                    "cycle": cycle,
                    "uncorrectable": int(dut.result_uncorrectable.value),
                    "fixed": int(dut.result_fixed.value),
                    "position": int(dut.result_position.value),
                    "value": int(dut.result_value.value),
                }
            )
        if int(dut.beat_valid.value) and int(dut.beat_ready.value):
            first = int(dut.beat_first.value)
            last = int(dut.beat_last.value)
            assert first == (not beats), f"beat_first out of place in cycle {cycle}"
            beats.append(int(dut.beat_data.value))
            if last:
                assert len(beats) == model.BEATS, f"flit of {len(beats)} beats in cycle {cycle}"
                delivered.append(beats)
                beats = []
    assert not beats, "a flit was left part read"
    return results, delivered


def last_cycles(flits, gap):
    period = model.BEATS + gap
    return [index * period + LAST_BEAT for index in range(len(flits))]


def check(flits, gap, results, delivered, spoilt):
    """Every flit gets one result on time, and all but `spoilt` get the reference's verdict."""
    assert len(results) == len(flits), f"{len(results)} results for {len(flits)} flits"
    assert len(delivered) == len(flits), f"{len(delivered)} flits delivered of {len(flits)}"
    for index, (flit, result, beats, last) in enumerate(
        zip(flits, results, delivered, last_cycles(flits, gap))
    ):
        assert result["cycle"] == last + RESULT_LATENCY, (
            f"flit {index}: result {result['cycle'] - last} cycles after its last beat"
        )
        if index in spoilt:
            assert result["uncorrectable"], f"flit {index} was spoilt but judged correctable"
            continue
        verdicts, corrected = model.reference_decode(flit)
        uncorrectable = any(kind == "uncorrectable" for kind, _, _ in verdicts)
        assert result["uncorrectable"] == uncorrectable, f"flit {index}: uncorrectable flag"
        for codeword, (kind, where, what) in enumerate(verdicts):
            got = (
                field(result["fixed"], codeword, 1),
                field(result["position"], codeword, 8),
                field(result["value"], codeword, 8),
            )
            assert got == (int(kind == "fixed"), where, what), f"flit {index} codeword {codeword}"
        want = [beat_of(bytes(corrected), beat) for beat in range(model.BEATS)]
        assert beats == want, f"flit {index}: corrected beats differ"


def shift_write_beat(dut):
    # every copy at once, which the vote cannot mask, so the framing check is what recovers
    count = dut.u_dut.u_write_beat
    for copy in range(COPIES):
        handle = getattr(count, f"copy{copy}_q")
        handle.value = (int(handle.value) + 1) % model.BEATS


# Fields of the flit buffer's voted read state, lowest bit first
READ_BEAT_SHIFT = 0
READ_HALF_SHIFT = 3
HALF_READY_SHIFT = 4
COPIES = 3


def flip_copies(register, mask, copies):
    for copy in copies:
        handle = getattr(register, f"copy{copy}_q")
        handle.value = int(handle.value) ^ mask


def flip_read_half(dut):
    # every copy at once, which the vote cannot mask, so the steering back is what recovers
    flip_copies(dut.u_dut.u_flit_buffer.u_read_state, 1 << READ_HALF_SHIFT, range(COPIES))


def flip_one_copy(path, mask, copy=0):
    def upset(dut):
        register = dut.u_dut
        for name in path:
            register = getattr(register, name)
        flip_copies(register, mask, [copy])

    return upset


@cocotb.test()
async def write_beat_shift_back_to_back(dut):
    """The write count jumps by one in all three copies at beat 3 of flit 5 in a back-to-back
    stream.

    Flit 5 is reported uncorrectable, so the receiver drops it and asks for a replay, and every
    other flit is judged and delivered as the reference decodes it.
    """
    rng = random.Random(SEED)
    flits = [random_flit(rng) for _ in range(16)]
    await start(dut)
    results, delivered = await stream(dut, flits, 0, 5 * model.BEATS + 3, shift_write_beat)
    check(flits, 0, results, delivered, spoilt={5})


@cocotb.test()
async def write_beat_shift_between_flits(dut):
    """The write count moves in all three copies while the input is idle, and only the next flit
    is lost."""
    rng = random.Random(SEED + 1)
    flits = [random_flit(rng) for _ in range(12)]
    gap = 6
    await start(dut)
    # cycle 10 of flit 3's slot lies in the gap after it
    upset_cycle = 3 * (model.BEATS + gap) + 10
    results, delivered = await stream(dut, flits, gap, upset_cycle, shift_write_beat)
    check(flits, gap, results, delivered, spoilt={4})


@cocotb.test()
async def read_half_flip_while_idle(dut):
    """The read half flips in all three copies while no flit waits, the reader steers back and
    nothing is lost."""
    rng = random.Random(SEED + 2)
    flits = [random_flit(rng) for _ in range(12)]
    gap = 20
    await start(dut)
    # flit 4 is read in the cycles 3 to 10 after its last beat, flit 5 starts 21 after it
    upset_cycle = 4 * (model.BEATS + gap) + 22
    results, delivered = await stream(dut, flits, gap, upset_cycle, flip_read_half)
    check(flits, gap, results, delivered, spoilt=set())


@cocotb.test()
async def read_half_flip_mid_read(dut):
    """The read half flips in all three copies at beat 3 of the read of flit 4 while the other
    half is empty."""
    rng = random.Random(SEED + 3)
    flits = [random_flit(rng) for _ in range(12)]
    gap = 20
    await start(dut)
    upset_cycle = 4 * (model.BEATS + gap) + 13
    results, delivered = await stream(dut, flits, gap, upset_cycle, flip_read_half)
    check(flits, gap, results, delivered, spoilt=set())


# Flit 4 ends in cycle 39 and its result comes in cycle 42. The sink stalls for four cycles
# after beat 1, so its last beat is read in cycle 53 while flit 5's result (cycle 50) already
# waits in the other half. Flit 6 writes over beat j of flit 4 only in cycle 48 + j, after it
# was read.
BOTH_READY_STALL = range(44, 48)
BOTH_READY_CYCLE = 51
FLIT4_LAST = 4 * model.BEATS + LAST_BEAT


def one_copy_case(upset, upset_cycle, stall=(), seed_offset=0, gap=0):
    async def case(dut):
        rng = random.Random(SEED + 10 + seed_offset)
        flits = [random_flit(rng) for _ in range(12)]
        await start(dut)
        results, delivered = await stream(dut, flits, gap, upset_cycle, upset, stall)
        check(flits, gap, results, delivered, spoilt=set())

    return case


@cocotb.test()
async def read_half_copy_both_ready(dut):
    """One copy of the read half flips while both halves are ready, and no beats swap."""
    await one_copy_case(
        flip_one_copy(["u_flit_buffer", "u_read_state"], 1 << READ_HALF_SHIFT),
        BOTH_READY_CYCLE,
        BOTH_READY_STALL,
    )(dut)


@cocotb.test()
async def read_beat_copy_mid_read(dut):
    """One copy of the read beat jumps by two at beat 4 of flit 4's read while flit 5 waits."""
    await one_copy_case(
        flip_one_copy(["u_flit_buffer", "u_read_state"], 2 << READ_BEAT_SHIFT, copy=1),
        BOTH_READY_CYCLE - 1,
        BOTH_READY_STALL,
        seed_offset=1,
    )(dut)


@cocotb.test()
async def half_ready_copy_set(dut):
    """One copy marks the empty half ready while the reader waits, and no extra flit leaves."""
    # with a gap of 20, flit 4 is read from half 0 in cycles 122 to 129 and flit 5's result
    # comes in cycle 150, so the reader waits at half 1 in cycle 135
    await one_copy_case(
        flip_one_copy(["u_flit_buffer", "u_read_state"], 2 << HALF_READY_SHIFT, copy=2),
        135,
        seed_offset=2,
        gap=20,
    )(dut)


@cocotb.test()
async def partial_half_copy_flip(dut):
    """One copy of flit 4's half tag flips in the cycle it moves on to the locator stage."""
    await one_copy_case(
        flip_one_copy(["u_partial_half"], 1), FLIT4_LAST + 1, seed_offset=3
    )(dut)


@cocotb.test()
async def located_half_copy_flip(dut):
    """One copy of flit 4's located half flips in the cycle its correction is loaded."""
    await one_copy_case(
        flip_one_copy(["u_located_half"], 1), FLIT4_LAST + 2, seed_offset=4
    )(dut)


@cocotb.test()
async def write_beat_copy_back_to_back(dut):
    """One copy of the write count drops from 3 to 2 at beat 3 of flit 5, back to back, and no
    flit is spoilt."""
    await one_copy_case(
        flip_one_copy(["u_write_beat"], 1), 5 * model.BEATS + 3, seed_offset=6
    )(dut)


@cocotb.test()
async def write_beat_copy_between_flits(dut):
    """One copy of the write count moves in the gap after flit 3, and flit 4 is not spoilt."""
    gap = 6
    await one_copy_case(
        flip_one_copy(["u_write_beat"], 4, copy=2),
        3 * (model.BEATS + gap) + 10,
        seed_offset=7,
        gap=gap,
    )(dut)


@cocotb.test()
async def write_half_copy_flip(dut):
    """One copy of the write half flips at beat 3 of flit 5, while flit 4 is being read."""
    await one_copy_case(
        flip_one_copy(["u_write_half"], 1), FLIT4_LAST + 4, seed_offset=5
    )(dut)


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


# Each case runs alone, because a failed assertion stops the simulation and would take the
# cases after it down too. The cases that flip one copy of a voted register build without the
# bound checkers, as the other upset tests do, so the port checks above are what decide.
@pytest.mark.parametrize(
    "testcase",
    [
        "write_beat_shift_back_to_back",
        "write_beat_shift_between_flits",
        "read_half_flip_while_idle",
        "read_half_flip_mid_read",
    ],
)
def test_fec_decoder_upset(testcase):
    run_case("fec_decoder_upset", TESTBENCH, testcase)


@pytest.mark.parametrize(
    "testcase",
    [
        "read_half_copy_both_ready",
        "read_beat_copy_mid_read",
        "half_ready_copy_set",
        "partial_half_copy_flip",
        "located_half_copy_flip",
        "write_half_copy_flip",
        "write_beat_copy_back_to_back",
        "write_beat_copy_between_flits",
    ],
)
def test_fec_decoder_vote(testcase):
    run_case("fec_decoder_upset_bare", TESTBENCH[:1], testcase)


def run_case(name, sources, testcase):
    # the cases share one build, so parallel workers take turns on it
    lock_path = build_root() / f"{name}.lock"
    lock_path.parent.mkdir(parents=True, exist_ok=True)
    with open(lock_path, "w", encoding="utf-8") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        run(
            name=name,
            toplevel="um_fec_decoder_tb",
            rtl=RTL,
            sources=sources,
            testcase=testcase,
            seed=SEED,
        )


if __name__ == "__main__":
    pytest.main([__file__])
