"""Single upsets of the packer's row consume and framing state under traffic."""

import fcntl
import random

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from cocotb_run import build_root, run
from packer_model import message_id
from test_packer import CLASSES, RTL, WATCHDOG_MS, Credit, Harness, Source, make_messages

SEED = 6011
MESSAGES = 60
UPSET_CYCLES = [400, 700, 1000, 1300]
MAX_CYCLES = 100000


def sizes(rng):
    return 4 * rng.randint(2, 128)


@cocotb.test(timeout_time=WATCHDOG_MS * 20, timeout_unit="ms")
async def consume_flipped(dut):
    """One copy of a class's consume flag flips in mid-traffic, once per class.

    Every message is whole and kept, so each class must consume exactly one row per beat its
    source sent, and every stream must decode whole.
    """
    rng = random.Random(SEED)
    sources = [
        Source(cls, random.Random(SEED * 10 + cls), make_messages(rng, cls, MESSAGES, sizes),
               outer_gap=(0.3, 1, 6))
        for cls in range(CLASSES)
    ]
    harness = Harness(dut, SEED, sources, Credit(rng, 128, (1, 1)))
    consumed = [0] * CLASSES

    async def count_consumes():
        # The far credit manager takes row_consume at the rising edge, so it is read just before
        # it, where an upset between the edges shows
        while True:
            await FallingEdge(dut.clk)
            await Timer(4, unit="ns")
            await ReadOnly()
            if int(dut.rst_n.value):
                value = int(dut.row_consume.value)
                for cls in range(CLASSES):
                    consumed[cls] += (value >> cls) & 1

    await harness.start()
    cocotb.start_soon(count_consumes())

    upsets = dict(zip(UPSET_CYCLES, range(CLASSES)))
    quiet = 0
    while quiet < 4 * harness.pause_timeout + 64:
        await harness.step()
        assert harness.cycle < MAX_CYCLES, "watchdog: traffic did not finish"
        if harness.cycle in upsets:
            cls = upsets[harness.cycle]
            handle = getattr(dut.u_dut.g_ingress[cls].u_ingress.u_consume, f"copy{cls % 3}_q")
            # just after the falling edge, so the value stands for exactly one clock edge
            await Timer(1, unit="ns")
            handle.value = int(handle.value) ^ 1
        if all(source.done() for source in sources):
            quiet += 1

    assert harness.cycle > max(UPSET_CYCLES), "traffic ended before the last upset"
    harness.check_streams()
    expected = [sum(len(m.beats) for m in source.messages) for source in sources]
    assert consumed == expected, (consumed, expected)


# Voted framing registers: (unit, instance, width)
FRAMING_REGISTERS = [
    ("u_arbiter", "u_fill", 1),
    ("u_arbiter", "u_write", 6),
    ("u_arbiter", "u_records", 4),
    ("u_arbiter", "u_open", 1),
    ("u_arbiter", "u_current", 2),
    ("u_arbiter", "u_segment_start", 6),
    ("u_arbiter", "u_offset", 12),
    ("u_arbiter", "u_force", 1),
    ("u_arbiter", "u_force_class", 2),
    ("u_flit_buffer", "u_plan_valid", 1),
    ("u_flit_buffer", "u_complete", 2),
    ("u_flit_buffer", "u_out_buffer", 1),
    ("u_flit_buffer", "u_out_beat", 3),
]
FRAMING_UPSETS = 24
FRAMING_FIRST_UPSET = 300
FRAMING_SPACING = 37


async def framing_copy_flipped(dut, unit, instance, width, counts=(MESSAGES,) * CLASSES,
                               when=None, upsets=FRAMING_UPSETS):
    """Flip one copy of a voted framing register 24 times (or `upsets`) in mid-traffic, a different bit and
    copy each time, in cycles where `when(dut)` holds if it is given. The harness checks every
    beat's parity and the decoded streams must be whole."""
    rng = random.Random(SEED + width)
    sources = [
        Source(cls, random.Random(SEED * 10 + cls),
               make_messages(rng, cls, counts[cls], sizes),
               outer_gap=(0.3, 1, 6))
        for cls in range(CLASSES)
    ]
    harness = Harness(dut, SEED, sources, Credit(rng, 128, (1, 1)))
    register = getattr(getattr(dut.u_dut, unit), instance)
    next_upset = FRAMING_FIRST_UPSET

    await harness.start()
    quiet = 0
    flips = 0
    while quiet < 4 * harness.pause_timeout + 64:
        await harness.step()
        assert harness.cycle < MAX_CYCLES, "watchdog: traffic did not finish"
        due = harness.cycle >= next_upset and flips < upsets
        if due and (when is None or when(dut)):
            handle = getattr(register, f"copy{flips % 3}_q")
            await Timer(1, unit="ns")
            handle.value = int(handle.value) ^ (1 << (flips % width))
            flips += 1
            next_upset = harness.cycle + FRAMING_SPACING
        if all(source.done() for source in sources):
            quiet += 1

    assert flips == upsets, "traffic ended before the last upset"
    harness.check_streams()


def framing_test(name, unit, instance, width, **options):
    async def case(dut):
        await framing_copy_flipped(dut, unit, instance, width, **options)

    case.__name__ = case.__qualname__ = name
    return cocotb.test(timeout_time=WATCHDOG_MS * 20, timeout_unit="ms")(case)


FRAMING_CASES = []
for _unit, _instance, _width in FRAMING_REGISTERS:
    FRAMING_CASES.append(f"{_instance[2:]}_copy_flipped")
    globals()[FRAMING_CASES[-1]] = framing_test(FRAMING_CASES[-1], _unit, _instance, _width)

# Classes 1 to 3 send a few messages only. Flipped while a carried dword forces class 0, the
# arbiter would wait without the vote for a class that has stopped sending.
FRAMING_CASES.append("force_class_copy_flipped_while_forced")
globals()[FRAMING_CASES[-1]] = framing_test(
    FRAMING_CASES[-1], "u_arbiter", "u_force_class", 2, counts=(4 * MESSAGES, 4, 4, 4), upsets=3,
    when=lambda dut: (int(dut.u_dut.u_arbiter.force_q.value) == 1
                      and int(dut.u_dut.u_arbiter.force_class_q.value) == 0))


def ingress(dut, cls):
    return dut.u_dut.g_ingress[cls].u_ingress


def mid_message(unit):
    return int(unit.in_message_q.value) == 1 and int(unit.draining_q.value) == 0


# Voted ingress registers: (instance, width, messages, sizes, condition). Each condition picks a
# cycle in which one plain flop would misframe a message: a checked beat lost, the last beat of a
# 36-byte message judged as a first beat (and dropped as too short), the rest of a message
# drained, or a 512-byte message's beat count moved up so that a good beat becomes an abort
# carrier.
INGRESS_VOTES = [
    ("u_beat_valid", 1, MESSAGES, sizes, lambda unit, bit: int(unit.beat_valid_q.value) == 1),
    ("u_in_message", 1, 5 * MESSAGES, lambda rng: 36, lambda unit, bit: mid_message(unit)),
    ("u_draining", 1, MESSAGES, sizes, lambda unit, bit: mid_message(unit)),
    ("u_beat_count", 4, MESSAGES, lambda rng: 512,
     lambda unit, bit: mid_message(unit) and not int(unit.beat_count_q.value) >> bit & 1),
]


async def ingress_copy_flipped(dut, instance, width, count, message_sizes, condition):
    """Flip one copy of a voted ingress register 24 times under traffic, a different class, bit
    and copy each time, in a cycle where `condition` holds. Every beat's parity must hold and
    every stream must decode whole."""
    rng = random.Random(SEED + 20 + width)
    sources = [
        Source(cls, random.Random(SEED * 10 + cls), make_messages(rng, cls, count, message_sizes),
               outer_gap=(0.3, 1, 6))
        for cls in range(CLASSES)
    ]
    harness = Harness(dut, SEED, sources, Credit(rng, 128, (1, 1)))
    next_upset = FRAMING_FIRST_UPSET

    await harness.start()
    quiet = 0
    flips = 0
    while quiet < 4 * harness.pause_timeout + 64:
        await harness.step()
        assert harness.cycle < MAX_CYCLES, "watchdog: traffic did not finish"
        cls = flips % CLASSES
        bit = flips // CLASSES % width
        unit = ingress(dut, cls)
        if harness.cycle >= next_upset and flips < FRAMING_UPSETS and condition(unit, bit):
            handle = getattr(getattr(unit, instance), f"copy{flips % 3}_q")
            await Timer(1, unit="ns")
            handle.value = int(handle.value) ^ (1 << bit)
            flips += 1
            next_upset = harness.cycle + FRAMING_SPACING
        if all(source.done() for source in sources):
            quiet += 1

    assert flips == FRAMING_UPSETS, "traffic ended before the last upset"
    harness.check_streams()
    assert harness.drops == 0 and harness.aborts == 0, (harness.drops, harness.aborts)


def ingress_vote_test(name, *options):
    async def case(dut):
        await ingress_copy_flipped(dut, *options)

    case.__name__ = case.__qualname__ = name
    return cocotb.test(timeout_time=WATCHDOG_MS * 20, timeout_unit="ms")(case)


for _vote in INGRESS_VOTES:
    FRAMING_CASES.append(f"{_vote[0][2:]}_copy_flipped")
    globals()[FRAMING_CASES[-1]] = ingress_vote_test(FRAMING_CASES[-1], *_vote)


# Checked framing fields. A skid entry keeps beat_info_t (last, aborted, dword count) in six bits
# per entry and its slot in two, and the port register keeps TKEEP, TLAST, the slot and the
# session-end flag of the beat it holds. Each target gives the register and bit to flip in the
# current cycle for a class, or None when this cycle does not suit it.
INFO_BITS = 6
INFO_LAST = 5
INFO_ABORTED = 4
SLOT_BITS = 2
SPOIL_DELAY = 2
SPOIL_WATCH = 300
# Valid bit and close flag of the flit buffer's plan register, from the layout of plan_t
PLAN_VALID_BIT = 82
PLAN_CLOSE_BIT = 10


def skid_head(unit):
    """Last, aborted and dword count of entry 0, or None when it is empty."""
    if not int(unit.queue_valid_q.value) & 1:
        return None
    info = int(unit.queue_info_q.value) & ((1 << INFO_BITS) - 1)
    return info >> INFO_LAST & 1, info >> INFO_ABORTED & 1, info & 0xF


def skid_target(bit, fits):
    def target(unit):
        head = skid_head(unit)
        if head is None or not fits(unit, *head):
            return None
        return unit.queue_info_q, bit

    return target


def port_held(unit):
    return int(unit.beat_valid_q.value) == 1 and int(unit.draining_q.value) == 0


def port_target(name, bit):
    def target(unit):
        return (getattr(unit, name), bit) if port_held(unit) else None

    return target


def slot_bit(slot):
    # Slot 3 does not exist, so the flip moves 0 and 1 into each other and 2 to 0
    return 1 if slot == 2 else 0


def port_slot(unit):
    return (unit.beat_slot_q, slot_bit(int(unit.beat_slot_q.value))) if port_held(unit) else None


def skid_slot(unit):
    if skid_head(unit) is None:
        return None
    return unit.queue_slot_q, slot_bit(int(unit.queue_slot_q.value) & ((1 << SLOT_BITS) - 1))


def skid_count(unit):
    return (unit.queue_count_q, 0) if skid_head(unit) is not None else None


def on_ingress(target):
    return lambda harness, cls: target(ingress(harness.dut, cls))


def last_close(harness, cls):
    """The close of the last flit, after every source has finished."""
    plan = harness.dut.u_dut.u_flit_buffer.plan_q
    value = int(plan.value)
    if cls or not all(source.done() for source in harness.sources):
        return None
    if not value >> PLAN_VALID_BIT & 1 or not value >> PLAN_CLOSE_BIT & 1:
        return None
    return plan, PLAN_CLOSE_BIT


CHECKED_FIELDS = [
    # A beat that goes on ends its message, and the rest arrives as a message of its own
    ("skid_last", on_ingress(skid_target(
        INFO_LAST, lambda unit, last, aborted, dwords: not last
        and int(unit.queue_valid_q.value) >> 1 & 1))),
    # The last beat of a message gains or loses a dword
    ("skid_dwords", on_ingress(skid_target(
        0, lambda unit, last, aborted, dwords: last and not aborted and 2 <= dwords <= 7))),
    # A full beat that goes on is read as empty
    ("skid_dwords_cleared", on_ingress(skid_target(
        3, lambda unit, last, aborted, dwords: not last and dwords == 8))),
    # A good message arrives aborted
    ("skid_aborted", on_ingress(skid_target(
        INFO_ABORTED, lambda unit, last, aborted, dwords: last and not aborted))),
    ("skid_slot", on_ingress(skid_slot)),
    ("skid_count", on_ingress(skid_count)),
    # A TKEEP bit makes the beat an abort carrier or a short message
    ("port_keep", on_ingress(port_target("beat_keep_q", 5))),
    ("port_last", on_ingress(port_target("beat_last_q", 0))),
    ("port_slot", on_ingress(port_slot)),
    ("port_session_end", on_ingress(port_target("beat_in_flush_q", 0))),
    # The last flit is never marked complete, so only the spoiled buffer offers its beats
    ("plan_close_at_end", last_close),
]


def check_prefix(harness):
    """Each class's decoded messages are its first ones, in order and intact."""
    for source in harness.sources:
        cls = source.cls
        for number, (status, dwords) in enumerate(harness.decoder.delivered[cls]):
            ident = message_id(dwords)
            assert ident == (cls, number), f"class {cls} message {number} arrived as {ident}"
            assert status == "ok", f"class {cls} message {number} aborted"
            assert dwords == source.messages[number].dwords, (
                f"class {cls} message {number} corrupted")


async def checked_field_flipped(dut, name, target):
    """Flip one bit of a checked framing field once under traffic, in the first cycle from 300 on
    that suits it, on the first class that it suits. The packer must spoil every beat from at most
    two cycles later, and the flits before that must decode into the first messages of each class,
    intact. Without the check the run ends and every stream must decode whole."""
    rng = random.Random(SEED + 40)
    sources = [
        Source(cls, random.Random(SEED * 10 + cls), make_messages(rng, cls, MESSAGES, sizes),
               outer_gap=(0.3, 1, 6))
        for cls in range(CLASSES)
    ]
    harness = Harness(dut, SEED, sources, Credit(rng, 128, (1, 1)))
    harness.spoil_allowed = True
    upset = None

    await harness.start()
    quiet = 0
    while quiet < 4 * harness.pause_timeout + 64:
        await harness.step()
        assert harness.cycle < MAX_CYCLES, "watchdog: traffic did not finish"
        if upset is None and harness.cycle >= FRAMING_FIRST_UPSET:
            for cls in range(CLASSES):
                chosen = target(harness, cls)
                if chosen is not None:
                    handle, bit = chosen
                    await Timer(1, unit="ns")
                    handle.value = int(handle.value) ^ (1 << bit)
                    # The step that follows covers the cycle of the upset
                    upset = harness.cycle
                    dut._log.info("%s: class %d bit %d flipped in cycle %d", name, cls, bit, upset)
                    break
        if harness.spoiled_at is not None and harness.cycle > harness.spoiled_at + SPOIL_WATCH:
            break
        if all(source.done() for source in sources):
            quiet += 1

    assert upset is not None, f"{name}: no cycle suited the upset"
    check_prefix(harness)
    if harness.spoiled_at is None:
        harness.check_streams()
        raise AssertionError(f"{name}: the upset was not seen")
    assert upset <= harness.spoiled_at <= upset + SPOIL_DELAY, (
        f"{name}: first spoiled beat in cycle {harness.spoiled_at}, upset in cycle {upset}")


def checked_field_test(name, target):
    async def case(dut):
        await checked_field_flipped(dut, name, target)

    case.__name__ = case.__qualname__ = name
    return cocotb.test(timeout_time=WATCHDOG_MS * 20, timeout_unit="ms")(case)


CHECKED_CASES = []
for _name, _target in CHECKED_FIELDS:
    CHECKED_CASES.append(f"{_name}_flipped")
    globals()[CHECKED_CASES[-1]] = checked_field_test(CHECKED_CASES[-1], _target)


# The bound checker ties row consumes to the beats it sees and would stop the run at the edge
# of the upset, so this build leaves it out
SOURCES = ["dv/tests/unit/packer/um_msg_packer_tb.sv"]


@pytest.mark.parametrize("testcase", ["consume_flipped"] + FRAMING_CASES + CHECKED_CASES)
def test_packer_upset(testcase):
    lock_path = build_root() / "packer_upset.lock"
    lock_path.parent.mkdir(parents=True, exist_ok=True)
    with open(lock_path, "w", encoding="utf-8") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        run(
            name="packer_upset",
            toplevel="um_msg_packer_tb",
            rtl=RTL,
            sources=SOURCES,
            testcase=testcase,
            build_args=["-Wno-fatal"],
        )


if __name__ == "__main__":
    pytest.main([__file__])
