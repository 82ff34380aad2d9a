"""Single upsets of the directory parser's captured and classified directory and of its plan FIFO."""

import fcntl

import cocotb
import pytest

import unpacker_model as um
from cocotb_run import build_root, run
from test_credit_upset import flip
from test_release_check import AFTER_FATAL_CYCLES, FLITS_AFTER, WARMUP_CYCLES, CheckBench, start_traffic
from test_unpacker import RTL, SEED, SOURCES, WATCHDOG_US, sizes_for

FATAL_WAIT = 200
TARGET_WAIT = 100

# The flipped flit: start(c), c ends at dword 19, c ends again at dword 50, pad. Both messages end
# in it, the first in beat 2 and the second in beat 6.
FIRST_END = 19
SECOND_END = 50
FLIT_ROWS = 7

# Bit positions in the packed registers, from the last field of each struct
RECORD_BITS = 8
CLASSIFIED_RECORD_BITS = 15
CLASSIFIED_CODE_LOW = 4
CLASSIFIED_START_CLASS_LOW = 8
SEGMENT_BITS = 11


def parser(dut):
    return dut.u_unpacker.u_parser


def capturing(dut):
    return int(parser(dut).capture_valid.value) == 1


def classifying(dut):
    return int(parser(dut).classified_valid.value) == 1


def plan_at_head(dut):
    return int(parser(dut).plan_waiting.value) == 1


def walking_beat3(dut):
    walker = dut.u_unpacker.u_walker
    return int(walker.flit_started.value) == 1 and int(walker.beat_index.value) == 3


def head_entry(dut):
    fifo = parser(dut).u_plan_fifo
    return fifo.storage[int(fifo.read_index.value)]


# Register to flip, its bit and the cycle to flip in. Each flip moves an end of the first or
# second message or files the first segment under another class, and the count flip adds a record
# that breaks the directory.
UPSETS = {
    "captured_code": (lambda dut: parser(dut).captured_directory, RECORD_BITS + 1, capturing),
    "captured_count": (lambda dut: parser(dut).captured_count, 0, capturing),
    "classified_code": (
        lambda dut: parser(dut).classified,
        CLASSIFIED_RECORD_BITS + CLASSIFIED_CODE_LOW + 1,
        classifying,
    ),
    "classified_start_class": (
        lambda dut: parser(dut).classified_flags,
        CLASSIFIED_START_CLASS_LOW,
        classifying,
    ),
    "head_segment0": (head_entry, 1, plan_at_head),
    "walked_segment1": (head_entry, SEGMENT_BITS + 2, walking_beat3),
}


async def plan_upset_case(dut, name, seed):
    """One bit of the flit's directory or plan flips before the walker uses it. RECEIVE_STATE
    alone is raised, no message of that flit or a later one leaves, and the next session
    delivers whole messages."""
    register, bit, condition = UPSETS[name]
    bench = CheckBench(dut, seed)
    await bench.start()
    start_traffic(bench)
    await bench.run(WARMUP_CYCLES)
    assert bench.fatal == 0 and bench.failed == 0, "fault before the upset"

    # Let the parser and walker empty, so the next plan is the flipped flit's
    bench.auto_refill = False
    reached = await bench.run(
        TARGET_WAIT,
        until=lambda: not bench.beats
        and bench.current is None
        and int(parser(dut).plan_waiting.value) == 0
        and int(parser(dut).drained.value) == 1,
    )
    assert reached, "the parser did not empty"
    # A class with no open message and room for the flit's seven rows
    idle_classes = [c for c in range(um.CLASSES) if bench.decoder.open[c] is None]
    assert idle_classes, "no class without an open message"
    msg_class = max(idle_classes, key=lambda c: bench.transmitter.credit_rows[c])
    assert bench.transmitter.credit_rows[msg_class] >= FLIT_ROWS, bench.transmitter.credit_rows
    bench.transmitter.credit_rows[msg_class] -= FLIT_ROWS
    records = [
        um.record(msg_class, um.START),
        um.record(msg_class, FIRST_END),
        um.record(msg_class, SECOND_END),
        um.record(0, um.PAD),
    ]
    flit = bench.number(um.build_flit(records, um.random_message(bench.rng, SECOND_END + 1)))
    bench.decoder.decode_failed()
    bench.flits_queued += 1
    beats, count, directory = um.flit_beats(flit)
    for index, beat in enumerate(beats):
        sideband = (count, directory) if index == 0 else (0, 0)
        bench.beats.append((beat, index == 0, index == um.BEATS - 1) + sideband)
    for _ in range(FLITS_AFTER):
        following = bench.transmitter.next_flit()
        if following is not None:
            bench.queue_flit(following)

    reached = await bench.run(TARGET_WAIT, until=lambda: condition(dut))
    assert reached, "no cycle for the flip"
    flip(register(dut), bit)
    passed_before = bench.passed
    dut._log.info("class %d flit flipped at %s bit %d", msg_class, name, bit)

    reached = await bench.run(FATAL_WAIT, until=lambda: bench.fatal & um.RECEIVE_STATE)
    assert reached, f"no RECEIVE_STATE after the upset, fatal {bench.fatal:#x}"
    await bench.run(5)
    assert bench.fatal == um.RECEIVE_STATE, f"fatal {bench.fatal:#x}"
    assert bench.passed == passed_before, "a flit passed after the upset"

    # Messages of earlier flits come out, and nothing of the flipped flit or later
    bench.ready_chance = [1.0] * um.CLASSES
    await bench.run(AFTER_FATAL_CYCLES)
    assert not bench.beats and bench.current is None, "release port stuck after the fatal error"
    bench.check_streams()
    delivered_old = [len(d) for d in bench.decoder.delivered]

    await bench.session_end()
    await bench.run(5)
    assert bench.fatal == 0
    assert bench.grant_counters() == [16] * 4, bench.grant_counters()
    bench.auto_refill = True
    for c in range(um.CLASSES):
        bench.queue_messages(c, sizes_for(bench.rng, 8))
    await bench.drain()
    bench.check_streams()
    assert bench.fatal == 0, f"fatal {bench.fatal:#x}"
    new_messages = [len(bench.received[c]) - delivered_old[c] for c in range(um.CLASSES)]
    assert min(new_messages) >= 8, new_messages


def make_test(name, seed):
    async def upset_test(dut):
        await plan_upset_case(dut, name, seed)

    upset_test.__name__ = f"plan_{name}"
    upset_test.__qualname__ = upset_test.__name__
    upset_test.__doc__ = plan_upset_case.__doc__
    return cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")(upset_test)


for _index, _name in enumerate(UPSETS):
    globals()[f"plan_{_name}"] = make_test(_name, SEED + 130 + _index)

CASES = [f"plan_{name}" for name in UPSETS]


@pytest.mark.parametrize("testcase", CASES)
def test_plan_upset(testcase):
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
