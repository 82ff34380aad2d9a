"""Retry slot freed and reused while a replay of it is still being read, at full size."""

import fcntl
import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from cocotb_run import build_root, run

ACK, NAK, GOBACK = 1, 2, 3
LINK_UP = 4
WIDTH_X4 = 3
SPACE = 1024
DEPTH = 64
BEATS = 8
WATCHDOG_US = 2000


class Sequencer:
    """Sequencer and far receiver around um_replay_tb, with our own record of every flit.

    Inputs are driven at the falling edge and outputs read there, before the inputs change.
    """

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.oldest = 0
        self.next = 0
        self.written = {}
        self.write_beats = None
        self.write_seq = None
        self.write_index = 0
        self.writes_wanted = 0
        self.stream = None
        self.stream_cycle = 0
        self.ready_pattern = "x4"
        self.starts_wanted = 0
        self.offers = []
        self.replayed = []
        self.held_off = 0
        self.wrapped = False

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("write_valid", "write_first", "write_last", "replay_start",
                     "replay_beat_ready", "lc_valid", "link_up", "retrain", "session_end"):
            getattr(dut, name).value = 0
        dut.write_data.value = 0
        dut.lc_kind.value = 0
        dut.lc_seq.value = 0
        dut.far_expected_seq.value = 0
        dut.link_state.value = LINK_UP
        dut.tx_width.value = WIDTH_X4
        # long timer and top limit, so no time-out go-back or escalation meets the rounds
        dut.replay_timeout.value = 0xFFFF
        dut.round_trip_x4.value = 160
        dut.round_trip_x2.value = 208
        dut.round_trip_x1.value = 304
        dut.escalation_limit.value = 15
        await Timer(1, unit="ns")
        Clock(dut.clk, 10, unit="ns").start()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def outstanding(self):
        return (self.next - self.oldest) % SPACE

    def ready(self):
        age = self.cycle - self.stream_cycle
        if self.ready_pattern == "x4":
            return True
        if self.ready_pattern == "x2":
            return age % 2 == 0
        if self.ready_pattern == "x1":
            return age % 4 == 0
        # stallK: take K beats, then nothing until 40 cycles after the start
        return len(self.stream[1]) < int(self.ready_pattern[5:]) or age > 40

    async def tick(self, lc=None):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1

        # outputs of the last edge
        full = int(dut.full.value)
        pending = int(dut.replay_pending.value)
        offer = int(dut.replay_seq.value)
        beat_valid = int(dut.replay_beat_valid.value)
        assert self.outstanding() <= DEPTH
        if self.outstanding() == DEPTH and self.write_beats is None:
            assert full, f"cycle {self.cycle}: full low with {DEPTH} flits outstanding"

        # replay stream
        stream_ends = False
        ready = 0
        if self.stream is not None:
            ready = int(self.ready())
            if ready and beat_valid:
                seq, beats = self.stream
                beats.append(int(dut.replay_beat_data.value))
                last = int(dut.replay_beat_last.value)
                assert last == (len(beats) == BEATS), (
                    f"cycle {self.cycle}: last flag on beat {len(beats) - 1}")
                if last:
                    stream_ends = True
                    self.check_replay(seq, beats)
        dut.replay_beat_ready.value = ready

        start = None
        if self.starts_wanted and pending and (self.stream is None or stream_ends):
            start = offer
        if stream_ends:
            self.stream = None
        dut.replay_start.value = int(start is not None)
        if start is not None:
            assert self.offers, f"cycle {self.cycle}: offer of {start} not expected"
            want = self.offers.pop(0)
            assert start == want, f"cycle {self.cycle}: offer {start}, expected {want}"
            self.stream = (start, [])
            self.stream_cycle = self.cycle
            self.starts_wanted -= 1

        # new payload flits, started as soon as full allows
        if self.write_beats is None and self.writes_wanted:
            if full:
                self.held_off += 1
            else:
                seq = int(dut.next_seq.value)
                assert seq == self.next, f"cycle {self.cycle}: next_seq {seq}, expected {self.next}"
                self.write_seq = seq
                self.write_beats = [self.rng.getrandbits(256) for _ in range(BEATS)]
                self.write_beats[0] = (self.write_beats[0] & ~(SPACE - 1)) | seq
                self.write_index = 0
                self.next = (self.next + 1) % SPACE
                self.writes_wanted -= 1
        if self.write_beats is not None:
            index = self.write_index
            dut.write_valid.value = 1
            dut.write_first.value = int(index == 0)
            dut.write_last.value = int(index == BEATS - 1)
            dut.write_data.value = self.write_beats[index]
            self.write_index += 1
            if index == BEATS - 1:
                self.written[self.write_seq] = self.write_beats
                self.write_beats = None
        else:
            dut.write_valid.value = 0
            dut.write_first.value = 0
            dut.write_last.value = 0

        # link control
        if lc is not None:
            kind, seq = lc[0], lc[1] % SPACE
            dut.lc_valid.value = 1
            dut.lc_kind.value = kind
            dut.lc_seq.value = seq
            self.apply(kind, seq)
        else:
            dut.lc_valid.value = 0

    def apply(self, kind, seq):
        # every number the rounds send lies inside the window
        assert (seq - self.oldest) % SPACE < self.outstanding(), f"{seq} outside the window"
        if kind == ACK:
            self.oldest = (seq + 1) % SPACE
        elif kind == GOBACK:
            self.oldest = seq

    def check_replay(self, seq, beats):
        assert seq in self.written, f"replay of {seq}, which was never written"
        for index, (got, expected) in enumerate(zip(beats, self.written[seq])):
            if got != expected:
                owners = [number for number, flit in self.written.items() if got in flit]
                raise AssertionError(f"cycle {self.cycle}: beat {index} of the replay of {seq} "
                                     f"differs from what was written (seen in flits {owners})")
        self.replayed.append(seq)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.tick()

    async def until(self, predicate, limit, what):
        for _ in range(limit):
            if predicate():
                return
            await self.tick()
        raise AssertionError(f"cycle {self.cycle}: timed out waiting for {what}")

    async def fill(self):
        self.writes_wanted = DEPTH - self.outstanding()
        await self.until(lambda: self.outstanding() == DEPTH and self.write_beats is None,
                         20 * DEPTH * BEATS, "a full window")

    async def idle(self):
        await self.until(lambda: self.stream is None and self.write_beats is None
                         and not self.writes_wanted, 2000, "the stream and writes to end")


async def reuse_round(bench, free, pattern, free_after):
    """Replay the oldest flit, free three slots from it while the replay is read, write at once.

    free_after is the number of replay beats taken before the free, or -1 for the start cycle.
    """
    dut = bench.dut
    await bench.fill()
    oldest = bench.oldest
    reused = (oldest + DEPTH) % SPACE
    bench.wrapped |= reused < oldest
    freed = 3
    if free == "ack":
        lc = (ACK, oldest + freed - 1)
    else:
        lc = (GOBACK, oldest + freed)

    # selective NAK, started at a flit boundary a few cycles after the offer
    await bench.tick(lc=(NAK, oldest))
    await bench.until(lambda: int(dut.replay_pending.value), 20, "the offer")
    await bench.run(4)
    bench.ready_pattern = pattern
    bench.offers = [oldest]
    bench.starts_wanted = 1
    held_off = bench.held_off
    if free_after < 0:
        await bench.tick(lc=lc)
        assert bench.stream is not None, "the start did not meet the free"
    else:
        await bench.until(lambda: bench.stream is not None, 20, "the start")
        await bench.until(lambda: len(bench.stream[1]) >= free_after, 100, "beats before the free")
        assert bench.stream is not None and bench.stream[0] == oldest
        await bench.tick(lc=lc)

    # new flits want the freed slots at once, the first one the slot being read
    bench.writes_wanted = freed
    await bench.until(lambda: bench.stream is None, 400, "the end of the replay")
    assert bench.replayed[-1] == oldest
    await bench.until(lambda: not bench.writes_wanted and bench.write_beats is None, 400,
                      "the new flits")
    held_off = bench.held_off - held_off

    # read the new flits back
    bench.ready_pattern = "x4"
    new_flits = [(reused + index) % SPACE for index in range(freed)]
    if free == "ack":
        await bench.tick(lc=(NAK, reused))
        bench.offers = [reused]
        bench.starts_wanted = 1
    else:
        # two go-back flits, then an ACK of every older flit moves the go-back to the new ones
        bench.offers = [(oldest + freed) % SPACE, (oldest + freed + 1) % SPACE]
        bench.starts_wanted = 2
        await bench.until(lambda: not bench.starts_wanted, 200, "two go-back flits")
        await bench.tick(lc=(ACK, reused - 1))
        bench.offers = list(new_flits)
        bench.starts_wanted = freed
    await bench.until(lambda: not bench.starts_wanted, 400, "the replays of the new flits")
    await bench.idle()
    assert reused in bench.replayed
    dut._log.info(f"{free} of {oldest} after {free_after} beats at {pattern}: new flit "
                  f"{reused} held off for {held_off} cycles")


ROUNDS = [
    ("ack", "stall0", -1),
    ("ack", "stall0", 0),
    ("ack", "stall1", 1),
    ("ack", "stall2", 2),
    ("ack", "x1", 0),
    ("ack", "x2", 1),
    ("goback", "stall0", -1),
    ("goback", "stall0", 0),
    ("goback", "x1", 0),
]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def slot_reused_during_replay(dut):
    bench = Sequencer(dut, 2126)
    await bench.start()

    # move the numbers close to the wrap, so the reused slots cross it
    bench.writes_wanted = SPACE
    while bench.next != SPACE - 44:
        lc = None
        if bench.outstanding() > DEPTH // 2 and bench.write_index == 1:
            lc = (ACK, bench.oldest + 7)
        await bench.tick(lc=lc)
    bench.writes_wanted = 0
    await bench.idle()
    await bench.tick(lc=(ACK, bench.next - 1))

    for free, pattern, free_after in ROUNDS:
        await reuse_round(bench, free, pattern, free_after)
    assert bench.wrapped, "no reused slot crossed the wrap"
    dut._log.info(f"{len(bench.replayed)} replays checked")


RTL = [
    "um_pkg.sv",
    "if/um_retry_if.sv",
    "if/um_rx_lc_if.sv",
    "if/um_alarm_if.sv",
    "if/um_link_status_if.sv",
    "lib/um_ram_1p.sv",
    "replay/um_retry_buffer.sv",
    "replay/um_replay_queue.sv",
    "replay/um_replay_controller.sv",
    "replay/um_replay.sv",
]
TESTBENCH = ["dv/checkers/um_replay_checker.sv", "dv/tests/unit/replay/um_replay_tb.sv"]


def test_retry_slot_busy():
    # shares the full-size build with the other replay tests, so workers take turns on it
    lock_path = build_root() / "replay.lock"
    lock_path.parent.mkdir(parents=True, exist_ok=True)
    with open(lock_path, "w", encoding="utf-8") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        run(name="replay", toplevel="um_replay_tb", rtl=RTL, sources=TESTBENCH,
            testcase="slot_reused_during_replay")


if __name__ == "__main__":
    pytest.main([__file__])
