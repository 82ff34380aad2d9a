"""Hold buffer unit tests: random arrival orders against an in-order release model."""

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from cocotb_run import run

SEED = 8808
WATCHDOG_MS = 40
BEAT_BITS = 256
RECORD_COUNT_LOW = 12
DIRECTORY_TOP_OFFSET = 17
MAX_RECORDS = 15


def config():
    args = cocotb.plusargs
    return (
        int(args.get("seq_bits", 10)),
        int(args.get("hold_flits", 32)),
        int(args.get("flit_beats", 8)),
    )


class Flit:
    def __init__(self, rng, seq, beats):
        self.seq = seq
        self.beats = [rng.getrandbits(BEAT_BITS) for _ in range(beats)]
        self.records = rng.randrange(16)
        self.directory = rng.getrandbits(8 * MAX_RECORDS)
        # The sideband is the flit's own bytes, as the receive checker sends it: the count in
        # header bits 15:12 and record r in byte 17 - r of the last beat
        self.beats[0] &= ~(0xF << RECORD_COUNT_LOW)
        self.beats[0] |= self.records << RECORD_COUNT_LOW
        for record in range(MAX_RECORDS):
            shift = 8 * (DIRECTORY_TOP_OFFSET - record)
            self.beats[-1] &= ~(0xFF << shift)
            self.beats[-1] |= ((self.directory >> (8 * record)) & 0xFF) << shift


class Bench:
    """Plays the receive checker's writes and the unpacker's ready against a release model."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.seq_bits, self.hold_flits, self.flit_beats = config()
        self.space = 1 << self.seq_bits
        self.cycle = 0
        self.reset_model()
        self.ready_rate = 1.0
        self.gap_rate = 0.0
        self.commands = {}

    def reset_model(self):
        self.flits = {}
        self.next_out = 0
        self.out_beat = 0
        self.writing = None
        self.write_beat = 0
        self.queue = []
        self.released = []
        self.dut_release = 0
        self.first_out_cycle = {}
        self.taken_cycles = []
        self.write_cycle = {}
        self.max_occupancy = 0

    async def start(self, clock=True):
        dut = self.dut
        if clock:
            dut.rst_n.value = 0
            self.idle()
            await Timer(1, unit="ns")
            Clock(dut.clk, 10, unit="ns").start()
        else:
            await FallingEdge(dut.clk)
            dut.rst_n.value = 0
            self.idle()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.reset_model()

    def idle(self):
        dut = self.dut
        dut.write_valid.value = 0
        dut.write_data.value = 0
        dut.write_first.value = 0
        dut.write_last.value = 0
        dut.write_seq.value = 0
        dut.write_record_count.value = 0
        dut.write_directory.value = 0
        dut.drop_beyond_gap.value = 0
        dut.session_restart.value = 0
        dut.release_ready.value = 0

    def offset(self, seq):
        return (seq - self.dut_release) % self.space

    def legal(self, seq):
        return (
            self.offset(seq) < self.hold_flits
            and seq not in self.flits
            and (self.writing is None or self.writing.seq != seq)
        )

    def drive(self):
        dut = self.dut
        c = self.cycle
        command = self.commands.pop(c, None)
        dut.drop_beyond_gap.value = int(command == "drop")
        dut.session_restart.value = int(command == "restart")
        if command == "drop":
            assert self.writing is None
            self.drop_model()
        if command == "restart":
            assert not self.flits and self.writing is None
            self.next_out = 0
        if (
            command is None
            and self.writing is None
            and self.queue
            and self.rng.random() >= self.gap_rate
        ):
            seq = self.queue[0]
            if self.legal(seq):
                self.queue.pop(0)
                self.writing = Flit(self.rng, seq, self.flit_beats)
                self.write_beat = 0
                self.write_cycle[seq] = c
        if self.writing is not None:
            flit = self.writing
            dut.write_valid.value = 1
            dut.write_data.value = flit.beats[self.write_beat]
            dut.write_first.value = int(self.write_beat == 0)
            dut.write_last.value = int(self.write_beat == self.flit_beats - 1)
            dut.write_seq.value = flit.seq
            dut.write_record_count.value = flit.records
            dut.write_directory.value = flit.directory
            if self.write_beat == 0:
                self.flits[flit.seq] = flit
            self.write_beat += 1
            if self.write_beat == self.flit_beats:
                self.writing = None
        else:
            dut.write_valid.value = 0
            dut.write_first.value = 0
            dut.write_last.value = 0
        self.ready = int(self.rng.random() < self.ready_rate)
        dut.release_ready.value = self.ready

    def drop_model(self):
        keep = set()
        seq = self.next_out
        while seq in self.flits:
            keep.add(seq)
            seq = (seq + 1) % self.space
        self.flits = {s: f for s, f in self.flits.items() if s in keep}

    def check(self):
        dut = self.dut
        c = self.cycle
        occupancy = int(dut.occupancy.value)
        assert occupancy <= self.hold_flits
        self.max_occupancy = max(self.max_occupancy, occupancy)
        if int(dut.release_valid.value):
            flit = self.flits.get(self.next_out)
            assert flit is not None, f"cycle {c}: release of {self.next_out}, which was never written"
            if self.out_beat == 0:
                self.first_out_cycle.setdefault(flit.seq, c)
            assert int(dut.release_first.value) == int(self.out_beat == 0)
            assert int(dut.release_last.value) == int(self.out_beat == self.flit_beats - 1)
            assert int(dut.release_data.value) == flit.beats[self.out_beat], (
                f"cycle {c}: beat {self.out_beat} of {flit.seq} wrong"
            )
            if self.out_beat == 0:
                assert int(dut.release_record_count.value) == flit.records
                assert int(dut.release_directory.value) == flit.directory
            if self.ready:
                self.taken_cycles.append(c)
                self.out_beat += 1
                if self.out_beat == self.flit_beats:
                    self.out_beat = 0
                    del self.flits[flit.seq]
                    self.released.append(flit.seq)
                    self.next_out = (self.next_out + 1) % self.space
        self.dut_release = int(dut.release_seq.value)
        self.empty = int(dut.empty.value)

    async def tick(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.drive()
        await ReadOnly()
        self.check()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.tick()

    async def drain(self, limit=3000):
        end = self.cycle + limit
        while self.queue or self.writing is not None or self.contiguous():
            await self.tick()
            assert self.cycle < end, f"hold buffer stuck at {self.next_out}, queue {self.queue[:4]}"
        await self.run(6)

    def contiguous(self):
        return self.next_out in self.flits


def window_order(rng, start, count, window, space):
    """Arrival order of start..start+count-1 where each arrives within the window of the oldest."""
    order = []
    waiting = list(range(count))
    while waiting:
        reach = [w for w in waiting if w - waiting[0] < window]
        pick = rng.choice(reach)
        waiting.remove(pick)
        order.append((start + pick) % space)
    return order


async def started(dut, seed, clock=True):
    bench = Bench(dut, seed)
    await bench.start(clock)
    return bench


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def bypass_timing(dut):
    """The next flit in order passes straight out one cycle after its first beat is written."""
    bench = await started(dut, SEED)
    bench.queue = [0]
    await bench.tick()
    assert bench.write_cycle[0] == bench.cycle
    await bench.drain()
    assert bench.first_out_cycle[0] == bench.write_cycle[0] + 1
    bench.queue = [1, 2, 3]
    await bench.drain()
    for seq in (1, 2, 3):
        assert bench.first_out_cycle[seq] == bench.write_cycle[seq] + 1, seq
    assert bench.released == [0, 1, 2, 3]
    assert bench.empty


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def stored_run_rate(dut):
    """Flits held behind a gap leave at one beat per cycle once the gap closes."""
    bench = await started(dut, SEED + 8)
    count = min(bench.hold_flits - 1, 6)
    bench.queue = list(range(1, count + 1))
    await bench.run(count * bench.flit_beats + 10)
    assert not bench.released and len(bench.flits) == count
    bench.queue = [0]
    await bench.drain()
    assert bench.released == list(range(count + 1))
    start = bench.first_out_cycle[1]
    beats = count * bench.flit_beats
    run = [cycle for cycle in bench.taken_cycles if cycle >= start]
    assert run == list(range(start, start + beats)), "a stored flit left with a bubble"


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def random_order_backpressure(dut):
    """Random arrival orders within the window, gaps between flits and random ready."""
    bench = await started(dut, SEED + 1)
    total = 0
    for ready_rate, gap_rate in ((1.0, 0.0), (0.5, 0.3), (0.9, 0.0), (0.2, 0.5), (1.0, 0.7)):
        bench.ready_rate = ready_rate
        bench.gap_rate = gap_rate
        count = 3 * bench.hold_flits
        bench.queue = window_order(bench.rng, bench.next_out, count, bench.hold_flits, bench.space)
        await bench.drain(limit=40 * count * bench.flit_beats)
        total += count
    assert len(bench.released) == total
    assert bench.empty


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def full_buffer(dut):
    """Every slot held while the output is stalled; then it drains in order."""
    bench = await started(dut, SEED + 2)
    bench.ready_rate = 0.0
    hold = bench.hold_flits
    bench.queue = list(range(1, hold)) + [0]
    await bench.run(hold * bench.flit_beats + 20)
    assert not bench.queue and bench.writing is None
    assert bench.max_occupancy == hold, bench.max_occupancy
    if bench.flit_beats > 3:
        # the output queue takes four beats, so flit 0 is still being read from its slot
        assert int(dut.slot_valid.value) == ((1 << hold) - 1) & ~1
    bench.ready_rate = 1.0
    await bench.drain()
    assert bench.released == list(range(hold))


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def drop_beyond_gap(dut):
    """A drop keeps the flits contiguous from R and the one being released."""
    bench = await started(dut, SEED + 3)
    hold = bench.hold_flits
    bench.ready_rate = 0.0
    bench.queue = [0, 1] + sorted({3, hold - 1})
    await bench.run(4 * bench.flit_beats + 10)
    bench.commands[bench.cycle + 1] = "drop"
    await bench.run(2)
    assert set(bench.flits) == {0, 1}
    bench.ready_rate = 1.0
    bench.queue = [2, 3, 4]
    await bench.drain()
    assert bench.released == [0, 1, 2, 3, 4]
    # a drop with nothing contiguous
    bench.queue = [6, 7]
    await bench.run(2 * bench.flit_beats + 6)
    bench.commands[bench.cycle + 1] = "drop"
    await bench.run(4)
    assert not bench.flits and int(dut.slot_valid.value) == 0
    bench.queue = [5, 6]
    await bench.drain()
    assert bench.released[-2:] == [5, 6]


async def advance_to_slot(bench, slot):
    """Release flits in order until R sits at the given slot."""
    count = (slot - bench.next_out) % bench.hold_flits
    bench.ready_rate = 1.0
    bench.queue = [(bench.next_out + step) % bench.space for step in range(count)]
    await bench.drain()
    assert bench.dut_release == bench.next_out and bench.dut_release % bench.hold_flits == slot


async def hold_then_drop(bench, offsets, kept):
    """Hold flits at these offsets from R with the output stalled, then drop beyond the gap."""
    start = bench.next_out
    bench.ready_rate = 0.0
    bench.queue = [(start + offset) % bench.space for offset in offsets]
    await bench.run(len(offsets) * bench.flit_beats + 10)
    assert not bench.queue and bench.writing is None
    bench.commands[bench.cycle + 1] = "drop"
    await bench.run(2)
    expected = {(start + offset) % bench.space for offset in kept}
    assert set(bench.flits) == expected
    # the flit at R is being read out, so its slot is already clear
    mask = 0
    for seq in expected:
        if 0 < bench.offset(seq) < bench.hold_flits:
            mask |= 1 << (seq % bench.hold_flits)
    assert int(bench.dut.slot_valid.value) == mask, (
        f"slots {int(bench.dut.slot_valid.value):#x} after the drop, expected {mask:#x}"
    )
    missing = [offset for offset in range(max(offsets) + 1) if offset not in kept]
    bench.ready_rate = 1.0
    bench.queue = [(start + offset) % bench.space for offset in missing]
    await bench.drain()
    assert bench.released[-(max(offsets) + 1):] == [
        (start + offset) % bench.space for offset in range(max(offsets) + 1)
    ]


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def drop_across_slot_wrap(dut):
    """A drop with R two slots below the wrap keeps the run through slot 0 and drops the rest."""
    bench = await started(dut, SEED + 6)
    hold = bench.hold_flits
    await advance_to_slot(bench, hold - 2)
    if hold >= 8:
        # slots hold-2, hold-1, 0, 1 held, a gap at slot 2, then slots 3 and 4
        await hold_then_drop(bench, offsets=[0, 1, 2, 3, 5, 6], kept=[0, 1, 2, 3])
    else:
        # slots hold-2, hold-1 and 0 held, then the gap
        await hold_then_drop(bench, offsets=[0, 1, 2], kept=[0, 1, 2])
    # slot 0 beyond the gap: slots hold-2, 0 and 1 held, the gap at slot hold-1
    await advance_to_slot(bench, hold - 2)
    await hold_then_drop(bench, offsets=[0, 2, 3], kept=[0])
    assert bench.empty


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def occupancy_behind_gap(dut):
    """Occupancy counts every flit held behind a gap at R, the one in slot 0 included."""
    bench = await started(dut, SEED + 7)
    hold = bench.hold_flits
    await advance_to_slot(bench, hold - 2)
    start = bench.next_out
    for offset in range(1, hold):
        bench.queue = [(start + offset) % bench.space]
        await bench.run(bench.flit_beats + 4)
        assert not bench.queue and bench.writing is None
        assert len(bench.flits) == offset
        for _ in range(3):
            await bench.tick()
            assert int(dut.occupancy.value) == offset, (
                f"occupancy {int(dut.occupancy.value)} with {offset} flits held, "
                f"slots {int(dut.slot_valid.value):#x}"
            )
    bench.queue = [start]
    await bench.drain()
    assert bench.released[-hold:] == [(start + offset) % bench.space for offset in range(hold)]
    assert int(dut.occupancy.value) == 0 and bench.empty


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def session_restart(dut):
    """R returns to zero on a restart given while empty; numbering starts again at 0."""
    bench = await started(dut, SEED + 4)
    bench.queue = list(range(5))
    await bench.drain()
    assert bench.empty and bench.dut_release == 5
    bench.commands[bench.cycle + 1] = "restart"
    await bench.run(3)
    assert bench.dut_release == 0
    bench.queue = [1, 0, 2]
    await bench.drain()
    assert bench.released == list(range(5)) + [0, 1, 2]


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def wrap_and_long_run(dut):
    """Numbers wrap more than once under random order and backpressure."""
    bench = await started(dut, SEED + 5)
    bench.ready_rate = 0.7
    bench.gap_rate = 0.2
    count = bench.space + bench.space // 2 if bench.space <= 64 else 1100
    bench.queue = window_order(bench.rng, 0, count, bench.hold_flits, bench.space)
    await bench.drain(limit=30 * count * bench.flit_beats)
    assert len(bench.released) == count


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def reset_under_traffic(dut):
    """Reset while flits are written, held and released; a write in the first cycle after it."""
    for reset_at in (3, 9, 25, 60):
        bench = await started(dut, SEED + 10 + reset_at, clock=reset_at == 3)
        bench.ready_rate = 0.5
        bench.queue = window_order(bench.rng, 0, 2 * bench.hold_flits, bench.hold_flits, bench.space)
        await bench.run(reset_at)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        bench.idle()
        await FallingEdge(dut.clk)
        bench.reset_model()
        bench.cycle = 0
        dut.rst_n.value = 1
        bench.queue = [0, 1]
        # first cycle after reset: the write starts here
        bench.drive()
        await ReadOnly()
        bench.check()
        assert bench.write_cycle[0] == 0
        await bench.drain()
        assert bench.released == [0, 1]


def build(name, parameters):
    run(
        name=name,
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
        sources=[
            "dv/tests/unit/hold/um_hold_buffer_tb.sv",
            "dv/checkers/um_reset_seen.sv",
            "dv/checkers/um_hold_buffer_checker.sv",
        ],
        parameters=parameters,
        plusargs=[
            f"+seq_bits={parameters['SEQ_BITS']}",
            f"+hold_flits={parameters['HOLD_FLITS']}",
            f"+flit_beats={parameters['FLIT_BEATS']}",
        ],
        seed=SEED,
    )


def test_hold_buffer():
    build("hold", {"SEQ_BITS": 10, "HOLD_FLITS": 32, "FLIT_BEATS": 8})


def test_hold_buffer_small():
    """The formal proof's sizes: 4-bit numbers, 4 flits of 2 beats."""
    build("hold_small", {"SEQ_BITS": 4, "HOLD_FLITS": 4, "FLIT_BEATS": 2})


if __name__ == "__main__":
    pytest.main([__file__])
