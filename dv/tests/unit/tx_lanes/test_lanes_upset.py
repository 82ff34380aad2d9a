"""Lane framing after a missing or stray beat, and idle lanes from the first cycle of reset."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

import lane_model as lm
from cocotb_run import run

MODE_FLITS = 3
WATCHDOG_US = 1000
BEAT_TO_LANE_CYCLES = 2


class Source:
    """Beat source ahead of the lanes, with one planned fault, and a recorder of the lanes."""

    def __init__(self, dut, seed, lanes=4):
        self.dut = dut
        self.rng = random.Random(seed)
        self.lanes = lanes
        self.cycle = 0
        self.beats = []
        self.index = 0
        self.hole_at = None
        self.hole_left = 0
        self.stray = False
        self.taken = []
        self.words = []
        self.current = None

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.beat_valid.value = 0
        dut.beat_data.value = 0
        dut.beat_first.value = 0
        dut.beat_last.value = 0
        dut.tx_mode.value = MODE_FLITS
        dut.tx_width.value = lm.CODE_OF_COUNT[self.lanes]
        dut.tx_lane_map.value = 0b11_10_01_00
        dut.tx_lane_enable.value = 0xF
        dut.local_param.value = 0x1234
        await Timer(1, unit="ns")
        Clock(dut.clk, 10, unit="ns").start()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        if self.current is None:
            if self.stray:
                # one beat of a flit whose start was lost
                self.current = ([self.rng.getrandbits(256)], None, 1)
                self.stray = False
            else:
                flit = lm.random_flit(self.rng)
                self.current = (lm.beats_of(flit), flit, 0)
        beats, flit, offset = self.current
        # the beat is withheld for one beat time, so the lanes find it missing
        if self.hole_at is not None and self.index == self.hole_at and flit is not None and self.hole_left == 0:
            self.hole_left = lm.words_per_flit(self.lanes) // lm.BEATS
        hole = self.hole_left > 0
        dut.beat_valid.value = int(not hole)
        dut.beat_data.value = beats[self.index]
        dut.beat_first.value = int(self.index + offset == 0)
        dut.beat_last.value = int(self.index + offset == lm.BEATS - 1)
        await ReadOnly()
        fire = int(dut.beat_ready.value) and not hole
        if fire:
            if self.index + offset == 0:
                self.taken.append((self.cycle, flit, self.hole_at))
            self.index += 1
            if self.index == len(beats):
                self.current = None
                self.index = 0
                if flit is not None:
                    self.hole_at = None
        if hole:
            self.hole_left -= 1
            if self.hole_left == 0:
                self.hole_at = -1
        data = int(dut.phy_tx_data.value)
        self.words.append([(data >> (64 * lane)) & lm.WORD_MASK for lane in range(lm.LANES)])
        self.cycle += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def until_flit_boundary(self):
        while self.current is not None:
            await self.step()

    def plain_slot(self, first_word):
        """Descrambled words of each active lane for the slot starting at `first_word`."""
        blocks = [c for c, words in enumerate(self.words) if lm.parse_block(words[0])]
        before = [c for c in blocks if c <= first_word]
        assert before, "no block ahead of the slot"
        position = first_word - before[-1]
        length = lm.words_per_flit(self.lanes)
        return [[self.words[first_word + w][lane] ^ lm.keystream(lane)[position - 1 + w]
                 for w in range(length)] for lane in range(self.lanes)]

    def check(self, after):
        """Every flit whose first beat was taken after `after` is on the lanes whole, and the
        slot of a flit with a missing beat is filler from that beat on."""
        length = lm.words_per_flit(self.lanes)
        whole = broken = 0
        for cycle, flit, hole_at in self.taken:
            first_word = cycle + BEAT_TO_LANE_CYCLES
            if cycle < after or first_word + length > len(self.words):
                continue
            slot = self.plain_slot(first_word)
            if hole_at is not None and hole_at >= 0:
                words_per_beat = length // lm.BEATS
                cut = hole_at * words_per_beat
                expected = lm.stripe(lm.fec_encode(flit), self.lanes)
                for lane in range(self.lanes):
                    assert slot[lane][:cut] == expected[lane][:cut], f"flit at {cycle}: words before the hole"
                    assert all(word == 0 for word in slot[lane][cut:]), f"flit at {cycle}: not filler after the hole"
                broken += 1
                continue
            assert lm.unstripe(slot, self.lanes) == lm.fec_encode(flit), f"flit taken at {cycle} is not whole"
            whole += 1
        return whole, broken


async def missing_beat(dut, lanes):
    source = Source(dut, 31, lanes)
    await source.start()
    await source.run(200)
    await source.until_flit_boundary()
    mark = source.cycle
    source.hole_at = 3
    await source.run(50)
    await source.until_flit_boundary()
    await source.run(lm.BLOCK_PERIOD)
    whole, broken = source.check(mark)
    assert broken == 1, f"{broken} broken flits"
    expected = lm.BLOCK_PERIOD // lm.words_per_flit(lanes) - 4
    assert whole >= expected, f"{whole} whole flits after the hole, expected about {expected}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def missing_beat_x4(dut):
    await missing_beat(dut, 4)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def missing_beat_x2(dut):
    await missing_beat(dut, 2)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def stray_beat(dut):
    source = Source(dut, 32)
    await source.start()
    await source.run(200)
    await source.until_flit_boundary()
    mark = source.cycle
    source.stray = True
    await source.run(lm.BLOCK_PERIOD)
    whole, broken = source.check(mark)
    assert broken == 0
    assert whole >= lm.BLOCK_PERIOD // 8 - 4, f"{whole} whole flits after the stray beat"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def idle_in_first_reset_cycle(dut):
    # No clock edge has happened yet, so the flops still hold their random initial values
    dut.rst_n.value = 0
    dut.beat_valid.value = 0
    dut.tx_mode.value = MODE_FLITS
    dut.tx_width.value = lm.WIDTH_X4
    dut.tx_lane_enable.value = 0xF
    await Timer(1, unit="ns")
    await ReadOnly()
    assert int(dut.phy_tx_idle.value) == 0xF, f"idle {int(dut.phy_tx_idle.value):04b} before the first edge"
    assert int(dut.phy_tx_data.value) == 0, "lane data before the first edge"

    # The worst power-up values of the output flops, as an X would settle
    await Timer(1, unit="ns")
    distributor = dut.u_tx_lanes.u_lane_distributor
    distributor.idle_q.value = 0
    distributor.data_q.value = (1 << (64 * lm.LANES)) - 1
    await ReadOnly()
    assert int(dut.phy_tx_idle.value) == 0xF, "idle low with the flops at zero"
    assert int(dut.phy_tx_data.value) == 0, "lane data with the flops at one"

    # Idle through the first edges of reset and until reset ends
    await Timer(1, unit="ns")
    Clock(dut.clk, 10, unit="ns").start()
    for _ in range(3):
        await FallingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.phy_tx_idle.value) == 0xF and int(dut.phy_tx_data.value) == 0
    # The first cycle after reset still shows the reset values of the flops
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ReadOnly()
    assert int(dut.phy_tx_idle.value) == 0xF, "lanes not idle in the first cycle after reset"
    assert int(dut.phy_tx_data.value) == 0, "lane data in the first cycle after reset"
    await FallingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.phy_tx_idle.value) == 0, "enabled lanes idle after reset"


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
# The bound checker is left out, because the faults break the handshake rules it asserts
SOURCES = ["dv/tests/unit/tx_lanes/um_tx_lanes_tb.sv"]


def test_lanes_upset():
    from cocotb_tools.runner import get_results

    # The reset case runs in a simulation of its own, since it needs the state before any edge
    failures = 0
    for cases in (["missing_beat_x4", "missing_beat_x2", "stray_beat"], "idle_in_first_reset_cycle"):
        results = run(name="lanes_upset", toplevel="um_tx_lanes_tb", rtl=RTL, sources=SOURCES,
                      testcase=cases)
        failures += get_results(results)[1]
    assert failures == 0, f"{failures} lane fault cases failed"
