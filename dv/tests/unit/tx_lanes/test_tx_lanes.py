"""FEC encoder and lane distributor against the lane model, reedsolo and galois."""

import random
from xml.etree import ElementTree

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import lane_model as lm
from cocotb_run import run, run_dir

MODE_OFF, MODE_FILLER, MODE_CONTROL, MODE_FLITS = 0, 1, 2, 3
WATCHDOG_US = 2000
BEAT_TO_LANE_CYCLES = 2

RTL = [
    "um_pkg.sv",
    "if/um_tx_beat_if.sv",
    "if/um_link_status_if.sv",
    "tx_lanes/um_scrambler.sv",
    "tx_lanes/um_block_crc8.sv",
    "tx_lanes/um_block_builder.sv",
    "tx_lanes/um_fec_encoder.sv",
    "tx_lanes/um_lane_distributor.sv",
    "tx_lanes/um_tx_lanes.sv",
]
SOURCES = [
    "dv/checkers/um_reset_seen.sv",
    "dv/checkers/um_tx_lanes_checker.sv",
    "dv/tests/unit/tx_lanes/um_tx_lanes_tb.sv",
]


class Config:
    def __init__(self, mode=MODE_OFF, lanes=(0, 1, 2, 3), enable=0, param=0):
        self.mode = mode
        self.lanes = list(lanes)
        self.enable = enable
        self.param = param

    def width_code(self):
        return lm.CODE_OF_COUNT.get(len(self.lanes), lm.WIDTH_NONE)

    def map_value(self):
        value = 0
        for slot, lane in enumerate(self.lanes):
            value |= lane << (2 * slot)
        return value

    def copy(self):
        return Config(self.mode, self.lanes, self.enable, self.param)


class TxBench:
    """Sequencer model on the beat input and a recorder of every lane word."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.config = Config()
        # The lanes register the mode and lane set, so a slot uses the previous cycle's
        self.sampled = Config()
        self.cycle = 0
        self.reset = True
        self.hole = False
        self.flit = None
        self.beat = 0
        self.fire = False
        self.valid = False
        # per cycle: (reset, config, data words, idle mask)
        self.log = []
        # flits whose first beat was taken: [flit, first beat cycle, config]
        self.taken = []
        self.beat_cycles = []

    async def start(self):
        Clock(self.dut.clk, 10, unit="ns").start()
        self.dut.rst_n.value = 0
        self.dut.beat_valid.value = 0
        self.dut.beat_data.value = 0
        self.dut.beat_first.value = 0
        self.dut.beat_last.value = 0
        self._drive_config()
        for _ in range(3):
            await self.step()

    def _drive_config(self):
        dut = self.dut
        dut.tx_mode.value = self.config.mode
        dut.tx_width.value = self.config.width_code()
        dut.tx_lane_map.value = self.config.map_value()
        dut.tx_lane_enable.value = self.config.enable
        dut.local_param.value = self.config.param

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        if self.reset:
            self.flit = None
            self.beat = 0
        elif self.fire:
            self.beat_cycles.append(self.cycle - 1)
            self.beat += 1
            if self.beat == lm.BEATS:
                self.flit = None
                self.beat = 0
        if self.flit is None:
            self.flit = lm.random_flit(self.rng)
        dut.rst_n.value = 0 if self.reset else 1
        sampled = self.sampled
        self.sampled = self.config.copy()
        self._drive_config()
        offering = self.config.mode in (MODE_CONTROL, MODE_FLITS) and not self.hole
        self.valid = self.beat > 0 or offering
        beats = lm.beats_of(self.flit)
        dut.beat_valid.value = int(self.valid)
        dut.beat_data.value = beats[self.beat]
        dut.beat_first.value = int(self.beat == 0)
        dut.beat_last.value = int(self.beat == lm.BEATS - 1)
        await ReadOnly()
        ready = int(dut.beat_ready.value)
        self.fire = bool(ready and self.valid and not self.reset)
        if self.fire and self.beat == 0:
            self.taken.append([self.flit, self.cycle, sampled])
        data = int(dut.phy_tx_data.value)
        words = [(data >> (64 * lane)) & lm.WORD_MASK for lane in range(lm.LANES)]
        self.log.append((self.reset, self.config.copy(), words, int(dut.phy_tx_idle.value)))
        self.cycle += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()


def decode(bench):
    """Decode the recorded lanes from the specification and check them against the taken flits."""
    log = bench.log
    # Segments between resets
    segments = []
    start = None
    for cycle, entry in enumerate(log):
        if entry[0]:
            if start is not None:
                segments.append((start, cycle))
                start = None
            # Reset is synchronous, so the lanes go idle from the second cycle of a reset
            if cycle > 0 and log[cycle - 1][0]:
                assert entry[3] == 0xF and all(w == 0 for w in entry[2]), f"cycle {cycle}: lanes not idle in reset"
        elif start is None:
            start = cycle
    if start is not None:
        segments.append((start, len(log)))

    plain = {}
    block_phase = {}
    for first, end in segments:
        # The position counter runs freely from reset, so the first block found fixes the phase
        phase = None
        for cycle in range(first + 1, end):
            for lane in range(lm.LANES):
                if not (log[cycle][3] >> lane) & 1 and lm.parse_block(log[cycle][2][lane]):
                    phase = cycle % lm.BLOCK_PERIOD
                    break
            if phase is not None:
                break
        for cycle in range(first + 1, end):
            config = log[cycle - 1][1]
            lanes_on = 0 if config.mode == MODE_OFF else config.enable
            words, idle = log[cycle][2], log[cycle][3]
            assert idle == (~lanes_on & 0xF), f"cycle {cycle}: idle {idle:04b}, lanes on {lanes_on:04b}"
            for lane in range(lm.LANES):
                if not (lanes_on >> lane) & 1:
                    assert words[lane] == 0, f"cycle {cycle}: idle lane {lane} carries data"
                    continue
                assert phase is not None, f"cycle {cycle}: lane {lane} on but no block in the segment"
                position = (cycle - phase) % lm.BLOCK_PERIOD
                if position == 0:
                    assert lm.parse_block(words[lane]) == (lane, config.param & ((1 << 19) - 1)), (
                        f"cycle {cycle}: lane {lane} block {words[lane]:016x} is wrong"
                    )
                else:
                    plain[(cycle, lane)] = words[lane] ^ lm.keystream(lane)[position - 1]
            if phase is not None:
                block_phase[cycle] = (cycle - phase) % lm.BLOCK_PERIOD

    # Flits at their slots, two cycles after the first beat was taken
    decoded = []
    used = set()
    for flit, taken_cycle, config in bench.taken:
        width = len(config.lanes)
        length = lm.words_per_flit(width)
        first_word = taken_cycle + BEAT_TO_LANE_CYCLES
        if first_word + length > len(log):
            continue
        assert first_word in block_phase, f"flit taken at {taken_cycle} has no block reference"
        position = block_phase[first_word]
        assert position >= 1 and (position - 1) % length == 0, f"flit at {first_word} is not slot-aligned ({position})"
        assert position - 1 + length <= lm.WORDS_PER_PERIOD, f"flit at {first_word} crosses a block"
        # A lane switched off (TX_MODE_OFF) cuts the flit on the lanes at once
        cells = [(cycle, lane) for lane in config.lanes for cycle in range(first_word, first_word + length)]
        if any(cell not in plain for cell in cells):
            for cycle, lane in cells:
                if (cycle, lane) not in plain:
                    earlier = log[cycle - 1][1]
                    assert earlier.mode == MODE_OFF or not (earlier.enable >> lane) & 1, (
                        f"flit word {cycle} on lane {lane} missing"
                    )
            used.update(cells)
            continue
        slots = []
        for lane in config.lanes:
            slots.append([plain[(cycle, lane)] for cycle in range(first_word, first_word + length)])
        used.update(cells)
        received = lm.unstripe(slots, width)
        expected = lm.fec_encode(flit)
        assert received[:250] == flit[:250], f"flit taken at {taken_cycle}: data differs at x{width}"
        assert received == expected, f"flit taken at {taken_cycle}: check bytes {received[250:].hex()} expected {expected[250:].hex()}"
        decoded.append(received)

    # Everything else is zero filler, apart from flits cut short by a reset
    cut = set()
    for _, end in segments[:-1]:
        cut.update(range(end - 40, end))
    for key, value in plain.items():
        if key not in used and key[0] not in cut and key[0] + 40 < len(log):
            assert value == 0, f"cycle {key[0]} lane {key[1]}: filler {value:016x} is not zero"
    if decoded:
        assert lm.check_codewords(decoded) == [], "galois finds a nonzero syndrome"
    return decoded


def flits_per_period(bench, config_check):
    """Count flit starts in every block period whose config held throughout, by period."""
    counts = []
    log = bench.log
    starts = [taken + BEAT_TO_LANE_CYCLES for _, taken, _ in bench.taken]
    blocks = [c for c in range(1, len(log)) if c > 0 and not log[c][0] and any(lm.parse_block(w) for w in log[c][2])]
    for first, second in zip(blocks, blocks[1:]):
        if second - first != lm.BLOCK_PERIOD:
            continue
        configs = {(log[c][1].mode, tuple(log[c][1].lanes)) for c in range(first - 40, second)}
        if len(configs) == 1 and config_check(log[first][1]):
            counts.append((len(log[first][1].lanes), sum(1 for s in starts if first < s < second)))
    return counts


async def expect_all_slots_used(bench):
    counts = flits_per_period(bench, lambda config: config.mode in (MODE_CONTROL, MODE_FLITS))
    assert counts, "no full period ran in a flit mode"
    for width, count in counts:
        assert count == lm.WORDS_PER_PERIOD // lm.words_per_flit(width), f"x{width}: {count} flits in a period"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def widths_full_lanes(dut):
    bench = TxBench(dut, 11)
    await bench.start()
    bench.reset = False
    bench.config = Config(MODE_FILLER, enable=0xF, param=0x5A5A5)
    await bench.run(300)
    for lanes, mode in (((0, 1, 2, 3), MODE_FLITS), ((0, 1), MODE_CONTROL), ((0,), MODE_FLITS)):
        bench.config = Config(mode, lanes, 0xF, bench.rng.getrandbits(19))
        await bench.run(2 * lm.BLOCK_PERIOD + 100)
        bench.config = Config(MODE_FILLER, lanes, 0xF, bench.config.param)
        await bench.run(60)
    bench.config = Config(MODE_OFF, enable=0xF)
    await bench.run(40)
    decoded = decode(bench)
    await expect_all_slots_used(bench)
    assert len(decoded) > 128 + 64 + 32, f"only {len(decoded)} flits decoded"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def lane_subsets(dut):
    bench = TxBench(dut, 12)
    await bench.start()
    bench.reset = False
    cases = [
        ((2, 3), 0xC),
        ((2, 3), 0xF),
        ((0, 1), 0x3),
        ((1,), 0x2),
        ((2,), 0x6),
        ((3,), 0x8),
        ((0,), 0x1),
        ((3, 2, 1, 0), 0xF),
    ]
    for lanes, enable in cases:
        # Lanes are switched off only while no flit is in flight, as the link manager does
        bench.config = Config(MODE_FILLER, bench.config.lanes, bench.config.enable, bench.config.param)
        await bench.run(40)
        bench.config = Config(MODE_FILLER, lanes, enable, bench.rng.getrandbits(19))
        await bench.run(50)
        bench.config = Config(MODE_FLITS, lanes, enable, bench.config.param)
        await bench.run(lm.BLOCK_PERIOD + 200)
    decoded = decode(bench)
    assert len(decoded) > 300, f"only {len(decoded)} flits decoded"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_configs(dut):
    bench = TxBench(dut, 13)
    await bench.start()
    bench.reset = False
    choices = [(0, 1, 2, 3), (0, 1), (2, 3), (0,), (1,), (2,), (3,), (1, 0), (3, 2, 1, 0)]
    for _ in range(14):
        mode = bench.rng.choice([MODE_FILLER, MODE_CONTROL, MODE_FLITS, MODE_FLITS, MODE_OFF])
        lanes = bench.rng.choice(choices)
        enable = bench.rng.choice([0xF, 0xF, bench.rng.getrandbits(4)])
        if enable != bench.config.enable:
            bench.config = Config(MODE_FILLER, bench.config.lanes, bench.config.enable, bench.config.param)
            await bench.run(40)
        bench.config = Config(mode, lanes, enable, bench.rng.getrandbits(19))
        await bench.run(bench.rng.randrange(20, 900))
    bench.config.mode = MODE_FILLER
    await bench.run(80)
    decoded = decode(bench)
    assert len(decoded) > 100, f"only {len(decoded)} flits decoded"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_under_traffic(dut):
    bench = TxBench(dut, 14)
    bench.config = Config(MODE_FLITS, (0, 1, 2, 3), 0xF, 0x1234)
    await bench.start()
    # A beat offered in the first cycle after reset is taken there
    bench.reset = False
    await bench.step()
    assert bench.fire and bench.taken and bench.taken[-1][1] == bench.cycle - 1, "first beat after reset not taken"
    await bench.run(700)
    for lanes, hold in (((0, 1), 3), ((2,), 1), ((0, 1, 2, 3), 5)):
        # Reset in the middle of a flit
        while bench.beat in (0, lm.BEATS - 1):
            await bench.step()
        bench.reset = True
        await bench.run(hold)
        bench.reset = False
        bench.config = Config(MODE_FLITS, lanes, 0xF, bench.rng.getrandbits(19))
        await bench.step()
        assert bench.fire and bench.taken[-1][1] == bench.cycle - 1, "first beat after reset not taken"
        await bench.run(lm.BLOCK_PERIOD + 300)
    # Flits cut by a reset are not decoded; drop them before checking
    complete = []
    resets = [c for c, entry in enumerate(bench.log) if entry[0]]
    for record in bench.taken:
        length = lm.words_per_flit(len(record[2].lanes))
        if not any(record[1] <= r <= record[1] + length + BEAT_TO_LANE_CYCLES for r in resets):
            complete.append(record)
    bench.taken = complete
    decoded = decode(bench)
    assert len(decoded) > 200, f"only {len(decoded)} flits decoded"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def hole_sends_zero_flit(dut):
    bench = TxBench(dut, 15)
    await bench.start()
    bench.reset = False
    bench.config = Config(MODE_FLITS, (0, 1), 0xF, 0x777)
    await bench.run(300)
    while bench.beat != lm.BEATS - 1:
        await bench.step()
    taken_before = len(bench.taken)
    bench.hole = True
    await bench.run(3)
    bench.hole = False
    await bench.run(lm.BLOCK_PERIOD + 100)
    decoded = decode(bench)
    holes = int(dut.u_tx_lanes.u_um_tx_lanes_checker.hole_count.value)
    assert holes == 1, f"checker saw {holes} holes"
    # The hole slot is zero filler (checked by decode) and the next flit follows one slot later
    first, second = bench.taken[taken_before - 1][1], bench.taken[taken_before][1]
    assert second - first == 2 * lm.words_per_flit(2), f"flits at {first} and {second} around the hole"
    assert len(decoded) > 60


def test_tx_lanes():
    run(
        name="lanes_tx",
        toplevel="um_tx_lanes_tb",
        rtl=RTL,
        sources=SOURCES,
        testcase=["widths_full_lanes", "lane_subsets", "random_configs", "reset_under_traffic"],
        shared=True,
    )


def test_tx_lanes_hole():
    # The hole assertion fires by design here, so the simulator exits with an error once the
    # cocotb checks are done. The cocotb result must still be a pass.
    with pytest.raises(RuntimeError):
        run(
            name="lanes_tx",
            toplevel="um_tx_lanes_tb",
            rtl=RTL,
            sources=SOURCES,
            testcase="hole_sends_zero_flit",
            plusargs=["+verilator+error+limit+10"],
            shared=True,
        )
    folder = run_dir("lanes_tx", "test_tx_lanes", "hole_sends_zero_flit")
    results = ElementTree.parse(folder / "test_tx_lanes_hole.result.xml").getroot()
    cases = [case for case in results.iter("testcase") if case.get("name") == "hole_sends_zero_flit"]
    assert len(cases) == 1, "no cocotb result for the hole test"
    assert cases[0].find("failure") is None and cases[0].find("error") is None, "hole test failed"


if __name__ == "__main__":
    pytest.main([__file__])
