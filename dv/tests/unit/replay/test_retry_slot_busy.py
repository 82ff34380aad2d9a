"""Retry slot freed and reused while a replay of it is still being read, at full size."""

import cocotb
import pytest
from cocotb.triggers import FallingEdge

from retry_bench import ACK, BEATS, DEPTH, GOBACK, NAK, SPACE, RetryBench, run_full_size, stored_beats

WATCHDOG_US = 2000


class Sequencer(RetryBench):
    """Inputs are driven at the falling edge and outputs read there, before the inputs change."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.writes_wanted = 0
        self.ready_pattern = "x4"
        self.starts_wanted = 0
        self.offers = []
        self.held_off = 0
        self.wrapped = False

    async def start(self):
        await super().start((160, 208, 304))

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
                self.written[self.write_seq] = stored_beats(self.write_beats)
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


def test_retry_slot_busy():
    run_full_size("test_retry_slot_busy", "slot_reused_during_replay")


if __name__ == "__main__":
    pytest.main([__file__])
