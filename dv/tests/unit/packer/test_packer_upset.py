"""Single upsets of the packer's row consume under traffic."""

import fcntl
import random

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from cocotb_run import build_root, run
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


# The bound checker ties row consumes to the beats it sees and would stop the run at the edge
# of the upset, so this build leaves it out
SOURCES = ["dv/tests/unit/packer/um_msg_packer_tb.sv"]


@pytest.mark.parametrize("testcase", ["consume_flipped"] + FRAMING_CASES)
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
