"""Upsets in the unpacker's output FIFOs under traffic: ring rows, output stage and pointers."""

import fcntl

import cocotb
import pytest

import unpacker_model as um
from cocotb_run import build_root, run
from test_credit_upset import SEED, SETTLE_CYCLES, UPSET_CYCLE
from test_ram_upset import RamBench, start_traffic
from test_unpacker import RTL, WATCHDOG_US, sizes_for

# coded_row_t from the last field up: data check bits, data, metadata check bits, metadata
GROUP_BITS = 64
GROUP_CHECK_BITS = 8
ROW_GROUPS = 4
ROW_DATA = ROW_GROUPS * GROUP_CHECK_BITS
ROW_META_CHECK = ROW_DATA + ROW_GROUPS * GROUP_BITS
META_CHECK_BITS = 4
ROW_META = ROW_META_CHECK + META_CHECK_BITS
META_BITS = 4
# egress_row_t: data, then metadata
STAGE_DATA = 0
STAGE_META = ROW_GROUPS * GROUP_BITS
# state_t: stage valid, count (3 bits), head (2 bits)
STATE_VALID = 0
STATE_COUNT = 1
STATE_HEAD = 4
DEPTH = 4
COPIES = 3

SLOW_CLASS = 2
FLIP_INTERVAL = 13
HOLD_CYCLES = 6
FATAL_WAIT = 400
AFTER_FATAL_CYCLES = 1500
RING_FIELDS = ["data", "check", "meta", "meta_check"]
STAGE_FIELDS = ["data", "meta"]
STATE_FIELDS = ["stage_valid", "count", "head"]
# Flips of each target that a run must reach, and the messages per class queued for them
MINIMUM_FLIPS = 3
SINGLE_MESSAGES = 160


def fifo(dut, msg_class):
    return dut.u_unpacker.u_buffer.g_egress[msg_class].u_fifo


def state(dut, msg_class):
    value = int(fifo(dut, msg_class).state.value)
    return {
        "stage_valid": value & 1,
        "count": (value >> STATE_COUNT) & 7,
        "head": (value >> STATE_HEAD) & 3,
    }


def toggle(handle, *bits):
    """Flips the bits in one write, because a write lands only at the end of the step."""
    value = int(handle.value)
    for bit in bits:
        value ^= 1 << bit
    handle.value = value


def ring_bit(field, group, offset):
    if field == "data":
        return ROW_DATA + group * GROUP_BITS + offset
    if field == "check":
        return group * GROUP_CHECK_BITS + offset
    if field == "meta":
        return ROW_META + offset
    return ROW_META_CHECK + offset


def waiting_slots(dut, msg_class):
    """Slots of the ring that hold a row still to be moved into the stage."""
    now = state(dut, msg_class)
    return [(now["head"] + ahead) % DEPTH for ahead in range(now["count"])]


class OutputBench(RamBench):
    def rows_before(self, msg_class, slot):
        """Rows of the class that leave before the row in `slot` of its ring."""
        now = state(self.dut, msg_class)
        return self.rows_taken[msg_class] + now["stage_valid"] + (slot - now["head"]) % DEPTH


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def single_upsets(dut):
    """One bit flipped at a time in every field of every ring slot, in each copy of the output
    stage's data and metadata, and in each copy of the head, count and stage valid, on every
    class in turn.

    A flipped ring row is corrected when it moves into the stage, and a flipped copy is outvoted,
    so every stream must come out whole with no fatal error. The bound checkers stay on, so an
    offer that changed or fell before its handshake fails the run.
    """
    bench = OutputBench(dut, SEED + 41)
    await bench.start()
    start_traffic(bench)
    for msg_class in range(um.CLASSES):
        bench.queue_messages(msg_class, sizes_for(bench.rng, SINGLE_MESSAGES))
    rng = bench.rng
    targets = (
        [("ring", field, slot) for field in RING_FIELDS for slot in range(DEPTH)]
        + [("stage", field, copy) for field in STAGE_FIELDS for copy in range(COPIES)]
        + [("state", field, copy) for field in STATE_FIELDS for copy in range(COPIES)]
    )
    flips = {target: 0 for target in targets}
    await bench.run(UPSET_CYCLE // 3)
    turn = 0
    while min(flips.values()) < MINIMUM_FLIPS and (not bench.transmitter.idle() or bench.beats):
        await bench.run(FLIP_INTERVAL)
        turn += 1
        msg_class = turn % um.CLASSES
        # The target flipped least so far goes first
        where, field, position = min(targets, key=lambda target: (flips[target], rng.random()))
        unit = fifo(dut, msg_class)
        now = state(dut, msg_class)
        if where == "ring":
            if position not in waiting_slots(dut, msg_class):
                continue
            group = rng.randrange(ROW_GROUPS)
            width = {"data": GROUP_BITS, "check": GROUP_CHECK_BITS}.get(field, META_BITS)
            toggle(unit.storage[position], ring_bit(field, group, rng.randrange(width)))
        elif where == "stage":
            if not now["stage_valid"]:
                continue
            # Hold the offer, so a wrong beat would show on a held tdata
            bench.stall_until[msg_class] = bench.cycle + HOLD_CYCLES
            base, width = (STAGE_DATA, 4 * GROUP_BITS) if field == "data" else (STAGE_META, META_BITS)
            copy = getattr(unit.u_stage, f"copy{position}_q")
            toggle(copy, base + rng.randrange(width))
        else:
            bit = {
                "stage_valid": STATE_VALID,
                "count": STATE_COUNT + rng.randrange(3),
                "head": STATE_HEAD + rng.randrange(2),
            }[field]
            toggle(getattr(unit.u_state, f"copy{position}_q"), bit)
        flips[(where, field, position)] += 1
    await bench.drain(40000)
    await bench.run(SETTLE_CYCLES)
    bench.check_streams()
    assert bench.fatal == 0, f"fatal {bench.fatal:#x}"
    dut._log.info("flips per target: %s", flips)
    short = {target: count for target, count in flips.items() if count < MINIMUM_FLIPS}
    assert not short, f"targets flipped too rarely: {short}"


# Two flipped bits in one code word of a ring row: field, group and the two offsets
DOUBLE_CASES = {
    "data_slot0": (0, "data", [3, 60]),
    "data_slot1": (1, "data", [17, 18]),
    "data_slot2": (2, "data", [0, 63]),
    "data_slot3": (3, "data", [40, 41]),
    "check_slot1": (1, "check", [2, 7]),
    "meta_slot2": (2, "meta", [0, 3]),
    "meta_check_slot3": (3, "meta_check", [1, 2]),
}


async def double_case(dut, name):
    """Two bits flipped in one group of a row waiting in the slow class's ring.

    The row must never be offered. The class delivers exactly the rows before it, so the
    message that holds it never shows its last beat, RECEIVE_STATE rises alone, and every other
    class goes on as after any receive-side fatal error. The class stays stopped, and
    RECEIVE_STATE returns, after a session end.
    """
    slot, field, offsets = DOUBLE_CASES[name]
    bench = OutputBench(dut, SEED + 42 + slot)
    await bench.start()
    start_traffic(bench)
    await bench.run(UPSET_CYCLE)
    reached = await bench.run(FATAL_WAIT, until=lambda: slot in waiting_slots(dut, SLOW_CLASS))
    assert reached, f"slot {slot} never held a waiting row"
    assert bench.fatal == 0, "fault before the upset"
    number = bench.rows_before(SLOW_CLASS, slot)
    unit = fifo(dut, SLOW_CLASS)
    group = 1 if field in ("data", "check") else 0
    toggle(unit.storage[slot], *[ring_bit(field, group, offset) for offset in offsets])

    reached = await bench.run(FATAL_WAIT, until=lambda: bench.fatal != 0)
    assert reached, "no fatal error after the double flip"
    assert bench.fatal == um.RECEIVE_STATE, f"fatal {bench.fatal:#x}"

    bench.ready_chance = [1.0] * um.CLASSES
    await bench.run(AFTER_FATAL_CYCLES)
    assert bench.rows_taken[SLOW_CLASS] == number, (bench.rows_taken[SLOW_CLASS], number)
    assert (int(dut.m_tvalid.value) >> SLOW_CLASS) & 1 == 0, "the row is offered"
    assert int(unit.stopped.value) == 1, "the class is not stopped"
    for msg_class in range(um.CLASSES):
        received = bench.received[msg_class]
        assert received == bench.decoder.delivered[msg_class][: len(received)], msg_class

    await bench.session_end()
    await bench.run(SETTLE_CYCLES)
    assert bench.fatal == um.RECEIVE_STATE, f"fatal {bench.fatal:#x} after the session end"
    assert bench.rows_taken[SLOW_CLASS] == number
    assert (int(dut.m_tvalid.value) >> SLOW_CLASS) & 1 == 0, "the row is offered after the end"


def make_double_test(name):
    async def double_test(dut):
        await double_case(dut, name)

    double_test.__name__ = f"double_{name}"
    double_test.__qualname__ = double_test.__name__
    double_test.__doc__ = double_case.__doc__
    return cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")(double_test)


for _name in DOUBLE_CASES:
    globals()[f"double_{_name}"] = make_double_test(_name)


# Both bound checkers of the unpacker stay on
SOURCES = [
    "dv/checkers/um_reset_seen.sv",
    "dv/checkers/um_msg_unpacker_checker.sv",
    "dv/checkers/um_output_fifo_checker.sv",
    "dv/tests/unit/unpacker/um_msg_unpacker_tb.sv",
]
CASES = ["single_upsets"] + [f"double_{name}" for name in DOUBLE_CASES]


@pytest.mark.parametrize("testcase", CASES)
def test_output_upset(testcase):
    lock_path = build_root() / "unpacker_output_upset.lock"
    lock_path.parent.mkdir(parents=True, exist_ok=True)
    with open(lock_path, "w", encoding="utf-8") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        run(
            name="unpacker_output_upset",
            toplevel="um_msg_unpacker_tb",
            rtl=RTL,
            sources=SOURCES,
            testcase=testcase,
            build_args=["-Wno-fatal"],
        )


if __name__ == "__main__":
    pytest.main([__file__])
