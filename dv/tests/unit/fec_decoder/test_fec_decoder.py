"""FEC decoder unit tests: corrections against reedsolo and galois, lanes, pacing and reset."""

import random
from collections import deque

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import fec_model as model
from cocotb_run import run

SEED = 5150
WATCHDOG_MS = 20
RESULT_LATENCY = 3
WIDTHS = (4, 2, 1)
PACE = {4: 1, 2: 2, 1: 4}
WIDTH_CODE = {4: 3, 2: 2, 1: 1}

# Lane maps by width: logical lane of each active slot, as the link manager may choose them
LANE_MAPS = {
    4: ([0, 1, 2, 3], [3, 2, 1, 0]),
    2: ([0, 1, 0, 0], [2, 3, 0, 0], [1, 0, 0, 0], [3, 2, 0, 0]),
    1: ([0, 0, 0, 0], [1, 0, 0, 0], [2, 0, 0, 0], [3, 0, 0, 0]),
}


class Expected:
    """One flit as the testbench sends it and the reference decodes it."""

    def __init__(self, raw, width, lane_map, note=""):
        self.raw = bytes(raw)
        self.width = width
        self.lane_map = lane_map
        self.note = note
        self.verdicts, corrected = model.reference_decode(raw)
        independent = model.galois_decode(raw)
        assert independent == self.verdicts, f"galois and reedsolo disagree ({note})"
        self.corrected = bytes(corrected)
        self.counts = model.lane_counts(self.verdicts, width, lane_map)
        self.last_cycle = None

    def beat(self, index):
        chunk = self.raw[model.BEAT_BYTES * index : model.BEAT_BYTES * (index + 1)]
        return int.from_bytes(chunk, "little")

    def corrected_beat(self, index):
        chunk = self.corrected[model.BEAT_BYTES * index : model.BEAT_BYTES * (index + 1)]
        return int.from_bytes(chunk, "little")


def field(value, index, width):
    return (value >> (width * index)) & ((1 << width) - 1)


def random_flit(rng):
    return model.encode(bytes(rng.getrandbits(8) for _ in range(model.FLIT_BYTES - 6)))


def single_errors(flit, rng, codewords):
    damaged = bytearray(flit)
    for codeword in codewords:
        position = rng.randrange(codeword, model.FLIT_BYTES, model.CODEWORDS)
        damaged[position] ^= rng.randrange(1, 256)
    return damaged


class Bench:
    """Drives raw beats, takes corrected beats and checks every result against the reference."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.in_reset = False
        self.stats = {"results": 0, "flits": 0, "fixed": 0, "uncorrectable": 0, "forced": 0}

    async def start(self):
        Clock(self.dut.clk, 10, unit="ns").start()
        dut = self.dut
        dut.rst_n.value = 0
        dut.in_valid.value = 0
        dut.in_data.value = 0
        dut.in_first.value = 0
        dut.in_last.value = 0
        dut.beat_ready.value = 0
        dut.rx_width.value = 3
        dut.rx_lane.value = 0b11100100
        for _ in range(3):
            await FallingEdge(dut.clk)
        self.cycle = 0

    def set_lanes(self, width, lane_map):
        self.dut.rx_width.value = WIDTH_CODE[width]
        self.dut.rx_lane.value = sum(lane << (2 * slot) for slot, lane in enumerate(lane_map))

    async def run(
        self,
        flits,
        pace=1,
        pause=0.0,
        gap=0,
        ready=1.0,
        reset_at=(),
        reset_cycles=3,
        limit=None,
    ):
        """Send `flits` (Expected) at one beat per `pace` cycles and check all that comes out.

        `pause` is the chance of a one-cycle hole before a beat (alignment blocks), `gap` idle
        cycles between flits, `ready` the chance of beat_ready in a cycle. The sink is forced to
        take a beat in the cycle its slot is rewritten, which is the specification's limit.
        `reset_at` lists cycles (from the start of this call) where rst_n falls.
        """
        dut = self.dut
        rng = self.rng
        pending = deque(flits)
        sent = []  # flits whose first beat went in since the last reset, in order
        results = 0  # results seen since the last reset
        delivered = 0  # flits whose beats were all taken since the last reset
        taken = []
        beat = 0
        next_beat_cycle = 0
        flit = None
        previous_in = None
        reset_left = 0
        resets = set(reset_at)
        limit = limit or (len(flits) * (model.BEATS * pace * 3 + gap + 40) + 200)

        for local in range(limit):
            await FallingEdge(dut.clk)
            self.cycle += 1

            # Reset for this cycle
            if local in resets:
                reset_left = reset_cycles
            in_reset = reset_left > 0
            dut.rst_n.value = 0 if in_reset else 1
            if in_reset:
                reset_left -= 1
                self.in_reset = True
                # Flits cut by the reset, or still in the buffer, are lost
                sent, results, delivered, taken = [], 0, 0, []
                flit, beat = None, 0
                dut.beat_ready.value = rng.getrandbits(1)
                dut.in_valid.value = rng.getrandbits(1)
                dut.in_data.value = rng.getrandbits(256)
                dut.in_first.value = rng.getrandbits(1)
                dut.in_last.value = rng.getrandbits(1)
                previous_in = None
                continue
            after_reset = self.in_reset
            self.in_reset = False

            # Raw tap shows last cycle's input
            if previous_in is not None:
                valid, data, first, last = previous_in
                assert int(dut.raw_valid.value) == valid, f"raw_valid in cycle {self.cycle - 1}"
                if valid:
                    assert int(dut.raw_data.value) == data, "raw_data"
                    assert (int(dut.raw_first.value), int(dut.raw_last.value)) == (first, last)

            # Result
            if int(dut.result_valid.value):
                assert results < len(sent), f"result with no flit in cycle {self.cycle}"
                self.check_result(sent[results])
                if delivered == results:
                    # Nothing ahead of it: its first beat is offered with the result
                    assert int(dut.beat_valid.value) and int(dut.beat_first.value), (
                        "first corrected beat not offered with the result"
                    )
                results += 1

            # Next input beat
            drive = False
            if flit is None and pending and (after_reset or local >= next_beat_cycle):
                flit = pending.popleft()
                beat = 0
                sent.append(flit)
            if flit is not None:
                hole = pause and rng.random() < pause
                drive = (after_reset or local >= next_beat_cycle) and not hole
            write_slot = (len(sent) - 1, beat) if drive else None

            # Sink: take at random, and always in the cycle the slot is rewritten
            valid_out = int(dut.beat_valid.value)
            read_slot = (delivered, len(taken))
            forced = write_slot == (read_slot[0] + 2, read_slot[1])
            if write_slot is not None:
                older = write_slot[0] - 2
                overrun = older > read_slot[0] or (
                    older == read_slot[0] and write_slot[1] > read_slot[1]
                )
                assert not overrun, f"the testbench overran the buffer in cycle {self.cycle}"
            take_ready = forced or rng.random() < ready
            if forced:
                self.stats["forced"] += 1
                assert valid_out, f"beat due for rewrite is not offered in cycle {self.cycle}"
            dut.beat_ready.value = int(take_ready)
            if valid_out:
                assert delivered < results, (
                    f"corrected beat before its result in cycle {self.cycle}: "
                    f"{delivered} delivered, {results} results, {len(sent)} sent, local {local}"
                )
            if valid_out and take_ready:
                data = int(dut.beat_data.value)
                first = int(dut.beat_first.value)
                last = int(dut.beat_last.value)
                index = len(taken)
                expected = sent[delivered]
                assert (first, last) == (index == 0, index == model.BEATS - 1), "beat framing"
                assert data == expected.corrected_beat(index), (
                    f"corrected beat {index} of flit {delivered} ({expected.note})"
                )
                taken.append(data)
                if last:
                    taken = []
                    delivered += 1
                    self.stats["flits"] += 1

            # Drive the input beat
            if drive:
                data = flit.beat(beat)
                first = int(beat == 0)
                last = int(beat == model.BEATS - 1)
                dut.in_valid.value = 1
                dut.in_data.value = data
                dut.in_first.value = first
                dut.in_last.value = last
                previous_in = (1, data, first, last)
                next_beat_cycle = local + pace
                if last:
                    flit.last_cycle = self.cycle
                    flit = None
                    next_beat_cycle += gap
                else:
                    beat += 1
            else:
                dut.in_valid.value = 0
                dut.in_first.value = rng.getrandbits(1)
                dut.in_last.value = rng.getrandbits(1)
                previous_in = (0, None, None, None)

            if not pending and flit is None and delivered == len(sent) and results == len(sent):
                break
        else:
            raise AssertionError(f"watchdog: {len(sent) - delivered} flits not delivered")
        # The last take happens at the coming edge, so the sink is idled one cycle later
        await FallingEdge(dut.clk)
        self.cycle += 1
        dut.beat_ready.value = 0
        assert not int(dut.beat_valid.value), "a corrected beat is left over"
        return delivered

    def check_result(self, expected):
        dut = self.dut
        note = expected.note
        assert self.cycle == expected.last_cycle + RESULT_LATENCY, (
            f"result {self.cycle - expected.last_cycle} cycles after raw last ({note})"
        )
        fixed = int(dut.result_fixed.value)
        position = int(dut.result_position.value)
        value = int(dut.result_value.value)
        for codeword, (kind, where, what) in enumerate(expected.verdicts):
            got = (
                field(fixed, codeword, 1),
                field(position, codeword, 8),
                field(value, codeword, 8),
            )
            want = (int(kind == "fixed"), where, what)
            assert got == want, f"codeword {codeword}: got {got}, reference {kind} {want} ({note})"
            if kind == "fixed":
                self.stats["fixed"] += 1
        uncorrectable = any(kind == "uncorrectable" for kind, _, _ in expected.verdicts)
        self.stats["uncorrectable"] += uncorrectable
        assert int(dut.result_uncorrectable.value) == uncorrectable, f"uncorrectable ({note})"
        counts = int(dut.result_lane_corrected.value)
        got_counts = [field(counts, lane, 2) for lane in range(4)]
        assert got_counts == expected.counts, (
            f"lane counts {got_counts} != {expected.counts} ({note})"
        )
        header = int(dut.result_header.value)
        got_header = [field(header, index, 8) for index in range(model.HEADER_BYTES)]
        assert got_header == model.header_bytes(expected.corrected), f"header ({note})"
        directory = int(dut.result_directory.value)
        got_directory = [field(directory, record, 8) for record in range(model.DIRECTORY_RECORDS)]
        assert got_directory == model.directory_bytes(expected.corrected), f"directory ({note})"
        self.stats["results"] += 1


async def started(dut, seed):
    bench = Bench(dut, random.Random(seed))
    await bench.start()
    return bench


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def single_errors_back_to_back(dut):
    """Clean flits and single errors in any codewords at x4 with no gap: always corrected."""
    bench = await started(dut, SEED)
    rng = bench.rng
    flits = []
    for index in range(240):
        codewords = [c for c in range(model.CODEWORDS) if rng.random() < 0.6]
        raw = single_errors(random_flit(rng), rng, codewords)
        flits.append(Expected(raw, 4, [0, 1, 2, 3], f"single {index} {codewords}"))
    bench.set_lanes(4, [0, 1, 2, 3])
    assert await bench.run(flits) == len(flits)
    for flit in flits:
        assert all(kind != "uncorrectable" for kind, _, _ in flit.verdicts)
        assert flit.corrected == bytes(model.encode(flit.corrected[:250])), "reference left errors"
    assert bench.stats["fixed"] > 300


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def check_byte_and_sideband_errors(dut):
    """Errors on the check bytes, the header bytes and the directory bytes, at every width."""
    bench = await started(dut, SEED + 1)
    rng = bench.rng
    targets = list(range(250, 256)) + list(range(0, 6)) + list(range(227, 242))
    for width in WIDTHS:
        lane_map = list(rng.choice(LANE_MAPS[width]))
        bench.set_lanes(width, lane_map)
        flits = []
        for position in targets:
            raw = bytearray(random_flit(rng))
            raw[position] ^= rng.randrange(1, 256)
            flits.append(Expected(raw, width, lane_map, f"byte {position} x{width}"))
        for index in range(12):
            raw = bytearray(random_flit(rng))
            for codeword in range(model.CODEWORDS):
                raw[rng.choice([p for p in targets if p % 3 == codeword])] ^= rng.randrange(1, 256)
            flits.append(Expected(raw, width, lane_map, f"three sideband bytes {index} x{width}"))
        assert await bench.run(flits, pace=PACE[width]) == len(flits)
    assert bench.stats["uncorrectable"] == 0


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def double_errors_match_reference(dut):
    """Two errors in one codeword: uncorrectable or miscorrected exactly as reedsolo decides."""
    bench = await started(dut, SEED + 2)
    rng = bench.rng
    alpha = model.ALPHA
    flits = []
    for index in range(150):
        raw = bytearray(random_flit(rng))
        codeword = rng.randrange(model.CODEWORDS)
        first, second = rng.sample(range(codeword, model.FLIT_BYTES, model.CODEWORDS), 2)
        kind = index % 3
        error = rng.randrange(1, 256)
        raw[first] ^= error
        if kind == 0:
            # equal values: S0 = 0 and S1 != 0
            raw[second] ^= error
        elif kind == 1:
            # values chosen so that S1 = 0 and S0 != 0
            length = model.codeword_length(codeword)
            degree_first = length - 1 - first // 3
            degree_second = length - 1 - second // 3
            value = model.GF(error) * alpha ** degree_first / alpha ** degree_second
            raw[second] ^= int(value)
        else:
            raw[second] ^= rng.randrange(1, 256)
        others = [c for c in range(model.CODEWORDS) if c != codeword and rng.random() < 0.5]
        raw = single_errors(raw, rng, others)
        flits.append(Expected(raw, 4, [3, 2, 1, 0], f"double {index} kind {kind} cw {codeword}"))
    bench.set_lanes(4, [3, 2, 1, 0])
    assert await bench.run(flits, ready=0.7) == len(flits)
    uncorrectable = sum(
        any(kind == "uncorrectable" for kind, _, _ in flit.verdicts) for flit in flits
    )
    miscorrected = len(flits) - uncorrectable
    assert uncorrectable > 100 and miscorrected > 10, (uncorrectable, miscorrected)


def burst_flits(rng, width, lane_map, lengths, offsets, solid=False, positions=None):
    flits = []
    bits = model.lane_bits(width)
    for slot in range(width):
        for length in lengths:
            for offset in offsets:
                if positions is None:
                    start = rng.randrange(0, bits - length - 8, 8) + offset
                    start = min(start, bits - length)
                    starts = [start]
                else:
                    starts = [s for s in positions if s % 8 == offset and s + length <= bits]
                for start in starts:
                    raw = model.burst(random_flit(rng), width, slot, start, length, rng, solid)
                    note = f"burst x{width} slot {slot} bit {start} length {length}"
                    flits.append(Expected(raw, width, lane_map, note))
    return flits


@cocotb.test(timeout_time=WATCHDOG_MS * 3, timeout_unit="ms")
async def bursts_up_to_17_bits_every_offset(dut):
    """Bursts of 1 to 17 bits at every bit offset on every lane at x4, x2 and x1: all corrected."""
    bench = await started(dut, SEED + 3)
    rng = bench.rng
    for width in WIDTHS:
        lane_map = list(rng.choice(LANE_MAPS[width]))
        bench.set_lanes(width, lane_map)
        flits = burst_flits(rng, width, lane_map, range(1, 18), range(8))
        assert await bench.run(flits, pace=PACE[width], pause=0.02) == len(flits)
        for flit in flits:
            assert all(kind != "uncorrectable" for kind, _, _ in flit.verdicts), flit.note
            assert flit.corrected == bytes(model.encode(flit.corrected[:250])), flit.note
    assert bench.stats["uncorrectable"] == 0


@cocotb.test(timeout_time=WATCHDOG_MS * 3, timeout_unit="ms")
async def bursts_17_bits_every_position_x4(dut):
    """A 17-bit burst starting at every bit of every lane at x4: all corrected."""
    bench = await started(dut, SEED + 4)
    rng = bench.rng
    lane_map = [0, 1, 2, 3]
    bench.set_lanes(4, lane_map)
    flits = []
    bits = model.lane_bits(4)
    for slot in range(4):
        for start in range(bits - 17 + 1):
            raw = model.burst(random_flit(rng), 4, slot, start, 17, rng)
            flits.append(Expected(raw, 4, lane_map, f"burst slot {slot} bit {start}"))
    assert await bench.run(flits) == len(flits)
    for flit in flits:
        assert flit.corrected == bytes(model.encode(flit.corrected[:250])), flit.note


@cocotb.test(timeout_time=WATCHDOG_MS * 3, timeout_unit="ms")
async def bursts_17_bits_every_phase_x2_x1(dut):
    """A 17-bit burst at each of the first and last 48 start bits of every lane at x2 and x1.

    The codewords along a lane repeat every three lane bytes, so 48 starts meet every bit
    offset against every codeword phase, at both ends of the flit.
    """
    bench = await started(dut, SEED + 9)
    rng = bench.rng
    for width in (2, 1):
        lane_map = list(rng.choice(LANE_MAPS[width]))
        bench.set_lanes(width, lane_map)
        bits = model.lane_bits(width)
        starts = list(range(48)) + list(range(bits - 17 - 47, bits - 17 + 1))
        flits = []
        for slot in range(width):
            for start in starts:
                raw = model.burst(random_flit(rng), width, slot, start, 17, rng)
                flits.append(Expected(raw, width, lane_map, f"x{width} slot {slot} bit {start}"))
        assert await bench.run(flits, pace=PACE[width], pause=0.02) == len(flits)
        for flit in flits:
            assert flit.corrected == bytes(model.encode(flit.corrected[:250])), flit.note


@cocotb.test(timeout_time=WATCHDOG_MS * 2, timeout_unit="ms")
async def bursts_18_to_24_bits(dut):
    """Unaligned 18 to 24-bit bursts match the reference, byte-aligned 24-bit ones are corrected."""
    bench = await started(dut, SEED + 5)
    rng = bench.rng
    for width in WIDTHS:
        lane_map = list(rng.choice(LANE_MAPS[width]))
        bench.set_lanes(width, lane_map)
        unaligned = burst_flits(rng, width, lane_map, range(18, 25), range(1, 8))
        aligned = burst_flits(rng, width, lane_map, [24], [0], solid=True)
        aligned += burst_flits(rng, width, lane_map, [24], [0])
        assert await bench.run(unaligned + aligned, pace=PACE[width]) == len(unaligned + aligned)
        for flit in aligned:
            assert flit.corrected == bytes(model.encode(flit.corrected[:250])), flit.note
        bad = sum(any(k == "uncorrectable" for k, _, _ in flit.verdicts) for flit in unaligned)
        assert bad > len(unaligned) // 4, f"x{width}: only {bad} unaligned bursts uncorrectable"


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def lane_counts_every_map(dut):
    """Corrected bytes per logical lane for every width and lane map, three errors per flit."""
    bench = await started(dut, SEED + 6)
    rng = bench.rng
    for width in WIDTHS:
        for lane_map in LANE_MAPS[width]:
            bench.set_lanes(width, list(lane_map))
            flits = []
            for index in range(16):
                raw = bytearray(random_flit(rng))
                # errors on one slot, so one lane can count three
                slot = index % width
                for codeword in range(model.CODEWORDS):
                    choices = [p for p in range(codeword, 256, 3) if p % width == slot]
                    if index % 2 or rng.random() < 0.5:
                        raw[rng.choice(choices)] ^= rng.randrange(1, 256)
                flits.append(Expected(raw, width, list(lane_map), f"lanes x{width} {lane_map}"))
            assert await bench.run(flits, pace=PACE[width], pause=0.05) == len(flits)
            assert any(3 in flit.counts for flit in flits)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def lane_charge_examples(dut):
    """The decoder's side of the bad-flit charge examples: which lanes had a corrected byte."""
    bench = await started(dut, SEED + 10)
    rng = bench.rng
    lane_map = [0, 1, 2, 3]
    bench.set_lanes(4, lane_map)
    cases = [
        # 4-byte burst on lane bytes 5-8 of lane 2: codeword 1 takes two errors
        ({22: 0x01, 26: 0x01, 30: 0x01, 34: 0x01}, [0, 0, 2, 0], ["fixed", "uncorrectable", "fixed"]),
        # two errors in codeword 0 found uncorrectable
        ({0: 0x01, 3: 0x01}, [0, 0, 0, 0], ["uncorrectable", "clean", "clean"]),
        # two errors in codeword 0 miscorrected at flit byte 6, on lane 2
        ({0: 0x03, 3: 0x05}, [0, 0, 1, 0], ["fixed", "clean", "clean"]),
    ]
    flits = []
    for errors, counts, kinds in cases:
        raw = bytearray(random_flit(rng))
        for position, value in errors.items():
            raw[position] ^= value
        flit = Expected(raw, 4, lane_map, f"example {sorted(errors)}")
        assert flit.counts == counts, flit.note
        assert [kind for kind, _, _ in flit.verdicts] == kinds, flit.note
        flits.append(flit)
    assert flits[2].verdicts[0][1] == 6
    assert await bench.run(flits) == len(flits)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def backpressure_at_the_limit(dut):
    """The sink stalls as long as it may at every width; it is forced only on the rewrite cycle."""
    bench = await started(dut, SEED + 7)
    rng = bench.rng
    for width, ready in ((4, 0.15), (4, 0.5), (2, 0.1), (1, 0.05)):
        lane_map = list(rng.choice(LANE_MAPS[width]))
        bench.set_lanes(width, lane_map)
        flits = []
        for index in range(40):
            codewords = [c for c in range(model.CODEWORDS) if rng.random() < 0.5]
            raw = single_errors(random_flit(rng), rng, codewords)
            flits.append(Expected(raw, width, lane_map, f"stall x{width} {index}"))
        forced = bench.stats["forced"]
        assert await bench.run(flits, pace=PACE[width], ready=ready) == len(flits)
        assert bench.stats["forced"] > forced, f"x{width}: the sink never reached the limit"


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def reset_under_traffic(dut):
    """Reset mid-flit, mid-result and mid-delivery; a new flit starts in the first cycle after."""
    bench = await started(dut, SEED + 8)
    rng = bench.rng
    lane_map = [0, 1, 2, 3]
    bench.set_lanes(4, lane_map)
    for reset_at in (5, 10, 12, 21, 30):
        flits = []
        for index in range(10):
            raw = single_errors(random_flit(rng), rng, range(model.CODEWORDS))
            flits.append(Expected(raw, 4, lane_map, f"reset at {reset_at} flit {index}"))
        delivered = await bench.run(flits, ready=0.6, reset_at=[reset_at])
        assert delivered >= 1, "nothing delivered after the reset"
    assert bench.stats["results"] >= 40


def test_fec_decoder():
    run(
        name="fec_decoder",
        toplevel="um_fec_decoder_tb",
        rtl=[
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
        ],
        sources=[
            "dv/tests/unit/fec_decoder/um_fec_decoder_tb.sv",
            "dv/checkers/um_reset_seen.sv",
            "dv/checkers/um_fec_decoder_checker.sv",
        ],
        seed=SEED,
    )


if __name__ == "__main__":
    pytest.main([__file__])
