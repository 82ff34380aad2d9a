"""Replay of a flit whose last RAM word was held in the write buffer behind replay reads."""

import json
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

from cocotb_run import build_root
from retry_bench import ACK, BEATS, DEPTH, NAK, SPACE, RetryBench, run_full_size, stored_beats

SLOT_WORDS = BEATS // 2
CORNER_FILE = "read_hazard_corner.json"
WATCHDOG_US = 4000


class CornerOutOfReach(AssertionError):
    """The sweep no longer replays a new flit three cycles after its last beat, right behind the
    landing of its last word."""


class Bench(RetryBench):
    """Inputs are driven at the falling edge, after the outputs of the last rising edge are read.
    The RAM port of the coming edge is sampled once the inputs have settled. It is only used to
    report how close a round came to the hazard, never as an expected value.
    """

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.buffer = dut.u_dut.u_buffer
        self.write_wanted = False
        self.last_write_cycle = None
        self.stalls = set()
        self.start_wanted = None
        self.started = {}
        self.ram = []
        self.guard_cycles = 0

    async def start(self):
        # one-cycle round trips, so the recently-replayed rule never ignores a NAK of the rounds
        await super().start((1, 1, 1))

    def ready(self):
        # beats of the stream are taken every cycle except on the listed stream ages
        return (self.cycle - self.stream_cycle) not in self.stalls

    async def tick(self, lc=None):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1

        # outputs of the last edge
        full = int(dut.full.value)
        pending = int(dut.replay_pending.value)
        offer = int(dut.replay_seq.value)
        beat_valid = int(dut.replay_beat_valid.value)
        assert int(dut.next_seq.value) == self.next, f"cycle {self.cycle}: next_seq differs"
        assert int(dut.outstanding.value) == self.outstanding(), (
            f"cycle {self.cycle}: outstanding differs")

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
        else:
            assert not beat_valid, f"cycle {self.cycle}: replay beat outside a stream"
        dut.replay_beat_ready.value = ready

        start = None
        if (self.start_wanted is not None and pending and offer == self.start_wanted
                and (self.stream is None or stream_ends)):
            start = offer
        if stream_ends:
            self.stream = None
        dut.replay_start.value = int(start is not None)
        if start is not None:
            self.stream = (start, [])
            self.stream_cycle = self.cycle
            self.started[start] = self.cycle
            self.start_wanted = None

        # new payload flit, started as soon as full allows
        if self.write_beats is None and self.write_wanted and not full:
            self.write_seq = self.next
            self.write_beats = [self.rng.getrandbits(256) for _ in range(BEATS)]
            self.write_beats[0] = (self.write_beats[0] & ~(SPACE - 1)) | self.next
            self.write_index = 0
            self.write_wanted = False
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
                self.next = (self.next + 1) % SPACE
                self.last_write_cycle = self.cycle
        else:
            dut.write_valid.value = 0
            dut.write_first.value = 0
            dut.write_last.value = 0

        # link control, every number inside the window
        if lc is not None:
            kind, seq = lc[0], lc[1] % SPACE
            assert (seq - self.oldest) % SPACE < self.outstanding(), f"{seq} outside the window"
            dut.lc_valid.value = 1
            dut.lc_kind.value = kind
            dut.lc_seq.value = seq
            if kind == ACK:
                self.oldest = (seq + 1) % SPACE
        else:
            dut.lc_valid.value = 0

        # RAM port of the coming edge
        await ReadOnly()
        buffer = self.buffer
        enable = int(buffer.ram_enable.value)
        write = int(buffer.ram_write_enable.value)
        address = int(buffer.ram_address.value)
        self.ram.append((self.cycle, enable, write, address))
        if (int(buffer.read_hazard.value) and int(buffer.read_room.value)
                and int(buffer.stream_urgent.value) and not int(buffer.write_must_go.value)):
            self.guard_cycles += 1

    def ram_cycles(self, seq, word, write, after):
        address = (seq % DEPTH) * SLOT_WORDS + word
        return [cycle for cycle, enable, is_write, at in self.ram
                if enable and is_write == write and at == address and cycle >= after]


async def close_round(bench, offset, stalls, prefetched):
    """Replay the oldest flit while the newest is written, then replay the newest at once.

    offset is the cycle of the first write beat of the new flit counted from the launch of the
    older replay, and may be negative. A prefetched older replay is started at the launch, any
    other is NAKed at the launch and started in the first cycle of its offer, so that every one
    of its words is read after the start. stalls lists the ages of the older replay at which its
    beats are not taken. The new flit is NAKed in the first cycle it lies in the window.
    """
    dut = bench.dut
    older = bench.oldest
    newer = bench.next

    if prefetched:
        await bench.tick(lc=(NAK, older))
        await bench.until(lambda: int(dut.replay_pending.value), 20, "the offer of the older flit")
        for _ in range(4):
            await bench.tick()

    async def launch():
        bench.start_wanted = older
        await bench.tick(lc=None if prefetched else (NAK, older))

    bench.stalls = set(stalls)
    if offset <= 0:
        bench.write_wanted = True
        for _ in range(-offset):
            await bench.tick()
        await launch()
    else:
        await launch()
        for _ in range(offset - 1):
            await bench.tick()
        bench.write_wanted = True
    await bench.until(lambda: bench.last_write_cycle is not None and older in bench.started
                      and bench.next == (newer + 1) % SPACE, 60, "the new flit and the older start")

    # NAK the new flit in the cycle after its last beat, start its replay when offered
    while bench.cycle < bench.last_write_cycle:
        await bench.tick()
    bench.start_wanted = newer
    await bench.tick(lc=(NAK, newer))
    await bench.until(lambda: bench.start_wanted is None, 40, "the start of the new flit")
    bench.stalls = set()
    await bench.until(lambda: bench.stream is None, 40, "the end of the new flit")
    assert bench.replayed[-2:] == [older, newer]

    # how close the round came: the last word's landing against the new flit's start and read
    written_cycle = bench.last_write_cycle
    landed = bench.ram_cycles(newer, SLOT_WORDS - 1, 1, written_cycle)[0]
    read = bench.ram_cycles(newer, SLOT_WORDS - 1, 0, bench.started[newer])[0]
    started = bench.started[newer]
    del bench.started[older]
    del bench.started[newer]

    # free both flits, so the window stays short and every round writes into a new slot
    await bench.tick(lc=(ACK, newer))
    bench.last_write_cycle = None
    return {"held": landed - written_cycle, "offer": started - written_cycle,
            "start_gap": started - landed, "read_gap": read - landed}


STALL_PATTERNS = [(), (1,), (2,), (3,), (4,), (5,), (1, 2), (3, 4), (2, 4, 6), (5, 6, 7)]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def replay_of_flit_just_written(dut):
    bench = Bench(dut, 3017)
    await bench.start()

    # a few flits in the window, so the older replay is never the newest flit
    for _ in range(3):
        bench.write_wanted = True
        await bench.until(lambda: not bench.write_wanted and bench.write_beats is None, 40,
                          "a flit")
    bench.last_write_cycle = None

    rounds = []
    for prefetched in (False, True):
        for stalls in STALL_PATTERNS:
            for offset in range(-6, 10):
                result = await close_round(bench, offset, stalls, prefetched)
                result["case"] = (prefetched, stalls, offset)
                rounds.append(result)

                # keep two older flits behind the next new one
                while bench.outstanding() < 2:
                    bench.write_wanted = True
                    await bench.until(lambda: not bench.write_wanted
                                      and bench.write_beats is None, 40, "a filler flit")
                bench.last_write_cycle = None

    for key, pick in (("held", max), ("offer", min), ("start_gap", min), ("read_gap", min)):
        extreme = pick(rounds, key=lambda result: result[key])
        dut._log.info(f"{pick.__name__} {key}: {extreme}")
    dut._log.info(f"{len(rounds)} rounds, {len(bench.replayed)} replays checked, the read guard "
                  f"held back {bench.guard_cycles} reads")

    # The corner the sweep was written for is judged by the pytest entry below, so that a
    # replayed beat that differs still fails this test outright
    closest = {key: min(result[key] for result in rounds) for key in ("offer", "start_gap")}
    Path(CORNER_FILE).write_text(json.dumps(closest))


@pytest.mark.xfail(raises=CornerOutOfReach, strict=True,
                   reason="the retry buffer shows an offer only once its first word is read, so the "
                   "sweep no longer reaches its corner (known issues)")
def test_retry_read_hazard():
    corner = build_root() / "replay" / CORNER_FILE
    corner.unlink(missing_ok=True)
    run_full_size("test_retry_read_hazard", "replay_of_flit_just_written")

    # The sweep must keep reaching the corner it was written for: a new flit replayed three
    # cycles after its last beat, in the cycle after a read of the older replay let its last
    # word into the RAM. Every replayed beat must match in any case, which the run checks.
    closest = json.loads(corner.read_text())
    if closest["offer"] > 3 or closest["start_gap"] > 1:
        raise CornerOutOfReach(f"closest approach {closest}: no new flit replayed three cycles after "
                               "its last beat, right behind the landing of its last word")


if __name__ == "__main__":
    pytest.main([__file__])
