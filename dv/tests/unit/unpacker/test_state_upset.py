"""Single upsets of the unpacker's FIFO pointers, walk state and control flags under traffic."""

import fcntl

import cocotb
import pytest

import unpacker_model as um
from cocotb_run import build_root, run
from test_credit_upset import ROW_BITS, SEED, SETTLE_CYCLES, UPSET_CYCLE, copy_handle, flip
from test_unpacker import ROWS_PER_UNIT, RTL, WATCHDOG_US, Bench, sizes_for

WAIT_CYCLES = 200


# Cycles in which the flipped register is in use
def fetching(unpacker):
    return int(unpacker.u_buffer.fetch_valid.value) == 1


def continuing(unpacker):
    """A directory is captured that continues the open segment, so it takes the open class."""
    parser = unpacker.u_parser
    return (
        int(parser.capture_valid.value) == 1
        and int(parser.open_segment.value) == 1
        and int(parser.is_start.value) & 1 == 0
    )


def walking(unpacker):
    return int(unpacker.u_walker.flit_started.value) == 1


def piece_waiting(unpacker):
    return int(unpacker.u_walker.out_valid.value) == 1


def committing_judged_flit(unpacker):
    """A commit of the flit being judged is written ahead of its verdict while the judge tag is odd. The
    flip of the tag's low bit then takes it one flit back, and without the vote the commit would look
    one flit ahead of the judge and be dropped."""
    buffer = unpacker.u_buffer
    return (
        int(buffer.commit_write.value) == 1
        and int(buffer.write_flits_ahead.value) == 0
        and int(unpacker.u_release_check.judge_tag.value) & 1 == 1
    )


# Vote register, class, copy, bit, and the cycle to flip in. Bits count from the last field of
# each packed struct.
UPSETS = {
    "egress_head": ("u_buffer.g_egress[{c}].u_fifo.u_state", 1, 0, 4, None),
    "egress_count": ("u_buffer.g_egress[{c}].u_fifo.u_state", 2, 2, 1, None),
    "fetch_class": ("u_buffer.u_fetch", 0, 1, 3, fetching),
    "write_queue": ("u_buffer.u_write_queue.u_pointers", 0, 0, 0, None),
    "beat_fifo": ("u_walker.u_beat_fifo.u_pointers", 0, 1, 3, None),
    "plan_fifo": ("u_parser.u_plan_fifo.u_pointers", 0, 2, 3, None),
    "capture_valid": ("u_parser.u_control", 0, 0, 4, None),
    "open_class": ("u_parser.u_control", 0, 1, 0, continuing),
    "walk_position": ("u_walker.u_walk", 0, 2, 3, walking),
    "piece_length": ("u_walker.u_output", 0, 0, 16, piece_waiting),
    "session_pending": ("u_control", 0, 1, 7, None),
    "stopped": ("u_control", 0, 2, 0, None),
    "fatal_cause": ("u_control", 0, 0, 1, None),
    "judge_tag": ("u_release_check.u_control", 0, 1, 1, committing_judged_flit),
    "pending_commit": ("u_buffer.g_pointer[{c}].u_pending", 1, 2, 8, None),
}


async def upset_case(dut, name):
    """Random traffic on all classes with credit fed back, one copy flipped in mid-traffic.

    Every stream must come out whole, no fatal error may be raised, and once the buffer is
    empty the grant counters and owed rows must match the rows the framing model counted.
    """
    path, msg_class, copy, bit, condition = UPSETS[name]
    bench = Bench(dut, SEED, pause_chance=0.08, switch_chance=0.15)
    await bench.start()
    for c in range(um.CLASSES):
        bench.queue_messages(c, sizes_for(bench.rng, 40), abort_chance=0.05)
    bench.valid_chance = 0.9
    bench.ready_chance = [0.9, 0.6, 0.5, 1.0]
    await bench.run(UPSET_CYCLE)
    if condition is not None:
        reached = await bench.run(WAIT_CYCLES, until=lambda: condition(dut.u_unpacker))
        assert reached, f"no cycle for the flip within {WAIT_CYCLES} cycles"
    assert bench.fatal == 0, "fault before the upset"
    assert any(bench.received), "no traffic before the upset"
    flip(copy_handle(dut, path, msg_class, copy), bit)
    await bench.drain(40000)
    await bench.run(SETTLE_CYCLES)
    bench.check_streams()
    assert bench.fatal == 0, f"fatal {bench.fatal:#x}"
    rows = bench.decoder.rows_opened
    expected = [(16 + rows[c] // ROWS_PER_UNIT) % 32 for c in range(um.CLASSES)]
    assert bench.grant_counters() == expected, (bench.grant_counters(), expected)
    owed = int(dut.u_unpacker.credit_rows.value)
    observed = [(owed >> (ROW_BITS * c)) & 0xFF for c in range(um.CLASSES)]
    assert observed == [128 - rows[c] % ROWS_PER_UNIT for c in range(um.CLASSES)], observed


def make_test(name):
    async def upset_test(dut):
        await upset_case(dut, name)

    upset_test.__name__ = f"upset_{name}"
    upset_test.__qualname__ = upset_test.__name__
    upset_test.__doc__ = upset_case.__doc__
    return cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")(upset_test)


for _name in UPSETS:
    globals()[f"upset_{_name}"] = make_test(_name)

# Same build as the credit upsets, without the bound checker
SOURCES = ["dv/tests/unit/unpacker/um_msg_unpacker_tb.sv"]
CASES = [f"upset_{name}" for name in UPSETS]


@pytest.mark.parametrize("testcase", CASES)
def test_state_upset(testcase):
    lock_path = build_root() / "unpacker_upset.lock"
    lock_path.parent.mkdir(parents=True, exist_ok=True)
    with open(lock_path, "w", encoding="utf-8") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        run(
            name="unpacker_upset",
            toplevel="um_msg_unpacker_tb",
            rtl=RTL,
            sources=SOURCES,
            testcase=testcase,
            build_args=["-Wno-fatal"],
        )


if __name__ == "__main__":
    pytest.main([__file__])
