"""Release check: one bit flipped in a released flit at the unpacker's input."""

import copy
import fcntl

import cocotb
import pytest

import unpacker_model as um
from cocotb_run import build_root, run
from test_unpacker import RTL, SEED, SOURCES, WATCHDOG_US, Bench, DiscardWatch, sizes_for

WARMUP_CYCLES = 300
FLITS_AFTER = 4
FATAL_WAIT = 200
AFTER_FATAL_CYCLES = 1200
CRC_FIELD_BIT = 8 * (um.CRC_BYTE % um.BEAT_BYTES)
FEC_BYTE = 250
RECORD_COUNT_BITS = 4
DIRECTORY_BITS = 8 * um.MAX_RECORDS


class CheckBench(Bench):
    """Counts the verdicts of the release check in every cycle."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed, pause_chance=0.05, switch_chance=0.1)
        self.check = dut.u_unpacker.u_release_check
        self.buffer_checker = dut.u_unpacker.u_um_msg_unpacker_checker
        self.passed = 0
        self.failed = 0
        self.flits_queued = 0
        self.commits_ahead = [0] * 4
        self.watch = DiscardWatch(dut)

    async def step(self):
        self.passed += int(self.check.verdict_pass.value)
        self.failed += int(self.check.verdict_fail.value)
        if int(self.buffer_checker.write_commit.value):
            self.commits_ahead[int(self.buffer_checker.write_flits_ahead.value)] += 1
        await super().step()

    def queue_flit(self, flit):
        self.flits_queued += 1
        super().queue_flit(flit)

    def next_ending_flit(self):
        """Queues transmitter flits until one would deliver a message, and returns it unqueued."""
        while True:
            flit = self.transmitter.next_flit()
            assert flit is not None, "the transmitter ran dry"
            trial = copy.deepcopy(self.decoder)
            before = sum(len(d) for d in trial.delivered)
            trial.decode(flit)
            if sum(len(d) for d in trial.delivered) > before:
                return flit, sum(len(d) for d in trial.delivered) - before
            self.queue_flit(flit)

    def queue_upset_flit(self, flit, where, bit):
        """Queues the flit with one bit flipped in a beat, the record count or the directory, a
        first or last mark flipped on beat `bit`, or, with good bytes, released `bit` numbers
        away from its header's or with an idle header."""
        self.flits_queued += 1
        if where == "number":
            flit = um.renumber(flit, self.release_seq + bit)
            self.release_seq = (self.release_seq + 1) % um.SEQ_MODULO
        elif where == "type":
            flit = um.renumber(flit, self.release_seq, um.IDLE_TYPE)
            self.release_seq = (self.release_seq + 1) % um.SEQ_MODULO
        else:
            flit = self.number(flit)
        beats, count, directory = um.flit_beats(flit)
        marks = [[index == 0, index == um.BEATS - 1] for index in range(um.BEATS)]
        if where == "count":
            count ^= 1 << bit
        elif where == "directory":
            directory ^= 1 << bit
        elif where == "first":
            marks[bit][0] = not marks[bit][0]
        elif where == "last":
            marks[bit][1] = not marks[bit][1]
        elif isinstance(where, int):
            beats[where] ^= 1 << bit
        for index, (beat, (first, last)) in enumerate(zip(beats, marks)):
            sideband = (count, directory) if index == 0 else (0, 0)
            self.beats.append((beat, first, last) + sideband)


def start_traffic(bench):
    for msg_class in range(um.CLASSES):
        bench.queue_messages(msg_class, sizes_for(bench.rng, 40, 2, 64))
    bench.valid_chance = 0.9
    bench.ready_chance = [0.9, 0.7, 1.0, 0.8]


async def upset_case(dut, where, bit, seed):
    """The flipped flit and every later one deliver nothing, RECEIVE_STATE is raised, and after a
    session end the new session starts with every row free and delivers whole messages."""
    bench = CheckBench(dut, seed)
    await bench.start()
    start_traffic(bench)
    await bench.run(WARMUP_CYCLES)
    assert bench.fatal == 0 and bench.failed == 0, "fault before the upset"

    # Flipped flit, then a few clean ones behind it
    bench.auto_refill = False
    await bench.run(40, until=lambda: len(bench.beats) < um.BEATS)
    flit, ending = bench.next_ending_flit()
    bench.decoder.decode_failed()
    bench.queue_upset_flit(flit, where, bit)
    for _ in range(FLITS_AFTER):
        bench.queue_flit(bench.transmitter.next_flit())
    dut._log.info("flit with %d ending messages flipped at %s bit %d", ending, where, bit)

    # A flipped sideband can also break the directory, and the parser reports that first
    reached = await bench.run(FATAL_WAIT, until=lambda: bench.fatal & um.RECEIVE_STATE)
    assert reached, f"no RECEIVE_STATE after the upset, fatal {bench.fatal:#x}"
    if where not in ("count", "directory"):
        assert bench.fatal == um.RECEIVE_STATE, f"fatal {bench.fatal:#x}"
    assert bench.failed >= 1

    # Every message of earlier flits comes out, and nothing of the flipped flit or later
    bench.ready_chance = [1.0] * um.CLASSES
    await bench.run(AFTER_FATAL_CYCLES)
    assert not bench.beats and bench.current is None, "release port stuck after the fatal error"
    bench.check_streams()
    delivered_old = [len(d) for d in bench.decoder.delivered]

    # The flipped flit and the flits behind it are counted once each, and only while stopped. The
    # first count leaves in the cycle after the first stopped cycle.
    dut._log.info("discarded flits counted (cycle, amount, stopped): %s", bench.watch.counted)
    counted = bench.watch.counted
    assert counted and counted[0][0] == bench.watch.first_stopped + 1, (
        f"first discarded count {counted[:1]}, first stopped cycle {bench.watch.first_stopped}"
    )
    assert bench.watch.total == 1 + FLITS_AFTER, counted
    assert all(stopped for _, _, stopped in counted), counted
    assert all(amount == 1 for _, amount, _ in counted[1:]), counted

    # The rows of the flipped flit are given back at the restart
    await bench.session_end()
    await bench.run(5)
    assert bench.fatal == 0
    assert bench.grant_counters() == [16] * 4, bench.grant_counters()
    bench.auto_refill = True
    for msg_class in range(um.CLASSES):
        bench.queue_messages(msg_class, sizes_for(bench.rng, 8))
    await bench.drain()
    bench.check_streams()
    assert bench.fatal == 0, f"fatal {bench.fatal:#x}"
    new_messages = [len(bench.received[c]) - delivered_old[c] for c in range(um.CLASSES)]
    assert min(new_messages) >= 8, new_messages
    assert bench.watch.total == 1 + FLITS_AFTER, "clean flits of the new session counted"


def beat_bit(beat, seed):
    """A bit of flit bytes 0-241 in the given beat."""
    last = um.CRC_BYTE % um.BEAT_BYTES if beat == um.BEATS - 1 else um.BEAT_BYTES
    return 8 * ((5 + 7 * beat + seed) % last) + seed % 8


UPSETS = {f"data_beat{beat}": (beat, beat_bit(beat, 3 + beat)) for beat in range(um.BEATS)}
UPSETS.update(
    {
        "header": (0, 9),
        "link_control": (0, 8 * 4 + 6),
        "crc_field_low": (um.BEATS - 1, CRC_FIELD_BIT + 3),
        "crc_field_high": (um.BEATS - 1, CRC_FIELD_BIT + 61),
        "record_count": ("count", 2),
        "directory_record0": ("directory", 5),
        "directory_record14": ("directory", DIRECTORY_BITS - 2),
        # Good bytes released in the wrong place, as after an upset of the number that files it
        "number_ahead": ("number", 1),
        "number_behind": ("number", -1),
        "number_slot_bit2": ("number", 4),
        "idle_type": ("type", um.IDLE_TYPE),
        "first_missing": ("first", 0),
        "first_spurious": ("first", 3),
        "last_missing": ("last", um.BEATS - 1),
        "last_spurious": ("last", 2),
    }
)


def make_upset_test(name, where, bit, seed):
    async def upset_test(dut):
        await upset_case(dut, where, bit, seed)

    upset_test.__name__ = f"release_{name}"
    upset_test.__qualname__ = upset_test.__name__
    upset_test.__doc__ = f"One bit flipped in a released flit: {name}."
    return cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")(upset_test)


for index, (case_name, (case_where, case_bit)) in enumerate(UPSETS.items()):
    globals()[f"release_{case_name}"] = make_upset_test(case_name, case_where, case_bit, SEED + 90 + index)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def release_clean_random(dut):
    """Random clean traffic: every flit passes, and none fails."""
    bench = CheckBench(dut, SEED + 120)
    await bench.start()
    for msg_class in range(um.CLASSES):
        bench.queue_messages(msg_class, sizes_for(bench.rng, 60), abort_chance=0.05)
    bench.valid_chance = 0.85
    bench.ready_chance = [0.9, 0.6, 0.3, 1.0]
    await bench.drain(40000)
    await bench.run(10)
    bench.check_streams()
    assert bench.fatal == 0, f"fatal {bench.fatal:#x}"
    assert bench.failed == 0, f"{bench.failed} false verdicts"
    assert bench.passed == bench.flits_queued, (bench.passed, bench.flits_queued)
    assert not bench.watch.counted, bench.watch.counted
    dut._log.info("%d flits passed the release check, commits by flits ahead of the judged one %s",
                  bench.passed, bench.commits_ahead)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def release_number_wrap(dut):
    """More than 1,024 flits in one session: the numbers wrap past 1023 to 0 and every flit
    passes."""
    bench = CheckBench(dut, SEED + 122)
    await bench.start()
    for msg_class in range(um.CLASSES):
        bench.queue_messages(msg_class, sizes_for(bench.rng, 125, 120, 128))
    await bench.drain(30000)
    await bench.run(10)
    bench.check_streams()
    assert bench.fatal == 0, f"fatal {bench.fatal:#x}"
    assert bench.failed == 0, f"{bench.failed} false verdicts"
    assert bench.passed == bench.flits_queued > um.SEQ_MODULO, (bench.passed, bench.flits_queued)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def release_fec_bytes_unchecked(dut):
    """A flipped FEC byte (250-255) is outside the check: the flit passes and is delivered."""
    bench = CheckBench(dut, SEED + 121)
    await bench.start()
    start_traffic(bench)
    await bench.run(WARMUP_CYCLES)
    bench.auto_refill = False
    await bench.run(40, until=lambda: len(bench.beats) < um.BEATS)
    flit, _ = bench.next_ending_flit()
    bench.decoder.decode(flit)
    bench.queue_upset_flit(flit, um.BEATS - 1, 8 * (FEC_BYTE % um.BEAT_BYTES) + 4)
    bench.auto_refill = True
    await bench.drain()
    bench.check_streams()
    assert bench.fatal == 0, f"fatal {bench.fatal:#x}"
    assert bench.failed == 0


CASES = [f"release_{name}" for name in UPSETS] + [
    "release_clean_random",
    "release_number_wrap",
    "release_fec_bytes_unchecked",
]


@pytest.mark.parametrize("testcase", CASES)
def test_release_check(testcase):
    # Same build as the unpacker tests, bound checker included
    lock_path = build_root() / "unpacker.lock"
    lock_path.parent.mkdir(parents=True, exist_ok=True)
    with open(lock_path, "w", encoding="utf-8") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        run(
            name="unpacker",
            toplevel="um_msg_unpacker_tb",
            rtl=RTL,
            sources=SOURCES,
            testcase=testcase,
            build_args=["-Wno-fatal"],
        )


if __name__ == "__main__":
    pytest.main([__file__])
