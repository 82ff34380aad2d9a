"""Single upsets of the credit counters and row pointers under traffic."""

import fcntl

import cocotb
import pytest

import unpacker_model as um
from cocotb_run import build_root, run
from test_unpacker import ROWS_PER_UNIT, RTL, WATCHDOG_US, Bench, sizes_for

SEED = 5153
UPSET_CYCLE = 900
SETTLE_CYCLES = 400
TRANSMIT_STEPS = 400
TRANSMIT_UPSET_STEP = 200
ROW_BITS = 8
COUNTER_BITS = 5

# Counter, class, copy and bit of each receive-side case
RECEIVE_UPSETS = {
    "owed_rows": ("u_credit_manager.g_class[{c}].u_credit_rows", 1, 0, 3),
    "grant_counter": ("u_credit_manager.g_class[{c}].u_grant_counter", 2, 1, 0),
    "row_position": ("u_router.g_position[{c}].u_position", 0, 1, 3),
    "read_pointer": ("u_buffer.g_pointer[{c}].u_read_pointer", 3, 2, 3),
    "committed_end": ("u_buffer.g_pointer[{c}].u_committed_end", 1, 1, 4),
}

TRANSMIT_UPSETS = {
    "available_rows": ("u_credit_manager.g_class[{c}].u_rows_available", 2, 0, 4),
    "last_seen": ("u_credit_manager.g_class[{c}].u_last_seen", 1, 2, 1),
}


def copy_handle(dut, path, msg_class, copy):
    handle = dut.u_unpacker
    for part in path.format(c=msg_class).split("."):
        if "[" in part:
            name, index = part[:-1].split("[")
            handle = getattr(handle, name)[int(index)]
        else:
            handle = getattr(handle, part)
    return getattr(handle, f"copy{copy}_q")


def flip(handle, bit):
    handle.value = int(handle.value) ^ (1 << bit)


async def receive_case(dut, name):
    """Random traffic on all classes with credit fed back, one copy flipped in mid-traffic.

    Every stream must come out whole, no fatal error may be raised, and once the buffer is
    empty each class must have been granted 16 units plus one per 8 rows it received, as the
    framing model counts them.
    """
    path, msg_class, copy, bit = RECEIVE_UPSETS[name]
    bench = Bench(dut, SEED, pause_chance=0.08, switch_chance=0.15)
    await bench.start()
    for c in range(um.CLASSES):
        bench.queue_messages(c, sizes_for(bench.rng, 40), abort_chance=0.05)
    bench.valid_chance = 0.9
    bench.ready_chance = [0.9, 0.6, 0.5, 1.0]
    await bench.run(UPSET_CYCLE)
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


async def transmit_case(dut, name):
    """Counter steps and consumes against a count of available rows, one copy flipped midway."""
    path, msg_class, copy, bit = TRANSMIT_UPSETS[name]
    bench = Bench(dut, SEED + 1)
    await bench.start()
    rng = bench.rng
    counters = [0] * um.CLASSES
    seen = [0] * um.CLASSES
    available = [0] * um.CLASSES
    for step_number in range(TRANSMIT_STEPS):
        lc_valid = rng.random() < 0.3
        consume = 0
        for c in range(um.CLASSES):
            if available[c] > 0 and rng.random() < 0.4:
                consume |= 1 << c
        if lc_valid:
            for c in range(um.CLASSES):
                room = (128 - available[c] + ((consume >> c) & 1)) // ROWS_PER_UNIT
                counters[c] = (counters[c] + rng.randint(0, min(room, 16))) % 32
        dut.rx_lc_valid.value = int(lc_valid)
        dut.rx_lc_link_ctrl.value = sum(counters[c] << (12 + 5 * c) for c in range(um.CLASSES)) | 1
        dut.row_consume.value = consume
        for c in range(um.CLASSES):
            available[c] -= (consume >> c) & 1
            if lc_valid:
                available[c] += ((counters[c] - seen[c]) % 32) * ROWS_PER_UNIT
                seen[c] = counters[c]
        await bench.step()
        if step_number == TRANSMIT_UPSET_STEP:
            flip(copy_handle(dut, path, msg_class, copy), bit)
        value = int(dut.rows_available.value)
        observed = [(value >> (ROW_BITS * c)) & 0xFF for c in range(um.CLASSES)]
        assert observed == available, (step_number, observed, available)
        assert bench.fatal == 0, (step_number, f"fatal {bench.fatal:#x}")


def make_test(name, body):
    async def upset_test(dut):
        await body(dut, name)

    upset_test.__name__ = f"upset_{name}"
    upset_test.__qualname__ = upset_test.__name__
    upset_test.__doc__ = body.__doc__
    return cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")(upset_test)


for _name in RECEIVE_UPSETS:
    globals()[f"upset_{_name}"] = make_test(_name, receive_case)
for _name in TRANSMIT_UPSETS:
    globals()[f"upset_{_name}"] = make_test(_name, transmit_case)

# The bound checker compares the pointers and counters against each other and would stop the
# run at the edge of an upset, so these builds leave it out
SOURCES = ["dv/tests/unit/unpacker/um_msg_unpacker_tb.sv"]
CASES = [f"upset_{name}" for name in list(RECEIVE_UPSETS) + list(TRANSMIT_UPSETS)]


@pytest.mark.parametrize("testcase", CASES)
def test_credit_upset(testcase):
    # The cases share one build, so parallel workers take turns on it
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
