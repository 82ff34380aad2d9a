"""Single upsets in the port crossings: the flops the other upset runs leave alone, and windows."""

import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, Timer

from cocotb_run import run

sys.path.insert(0, str(Path(__file__).resolve().parent))
import test_egress_crossing as egress  # noqa: E402
import test_ingress_crossing as ingress  # noqa: E402

SEED = 6170
WATCHDOG_US = 1000
COPIES = 3

# Ingress entry from bit 0: data, data parity, control parity, TKEEP, TLAST, marker
DATA_MASK = (1 << ingress.BEAT_BITS) - 1
ENTRY_LAST = 305
ENTRY_MARKER = 306

# Egress port state from bit 0: drop count (3 bits), stop, dropping, closing, open, bank, valid
STATE_BANK = 7
ROW_LAST = egress.ROW_META + 3


class EscapedUpset(Exception):
    """One upset reached a port as a wrong, lost or repeated beat, and no fatal cause was raised."""


def flip_bit(handle, rng):
    """Flips one random bit of a flop or of one element of a packed array of copies."""
    value = handle.value
    if isinstance(value, (list, tuple)):
        return flip_bit(handle[rng.randrange(len(value))], rng)
    try:
        width = len(handle)
    except TypeError:
        width = 1
    bit = rng.randrange(width)
    handle.value = int(value) ^ (1 << bit)
    return f"{handle._path} bit {bit}"


async def hold_for_one_cycle(handle, value, clock):
    """Holds a check output at `value` up to the next falling edge of `clock`."""
    handle.value = Force(value)
    await FallingEdge(clock)
    handle.value = Release()


# Ingress

class IngressRecord(ingress.Scoreboard):
    """The ingress scoreboard, noting every beat that differs from the one expected instead of
    stopping the run there. Each note holds the core cycle, the beat, the one expected and the
    data parity handed over."""

    bench = None
    notes = None

    def deliver(self, data, keep, last, parity):
        wanted = self.expected.popleft() if self.expected else None
        seen = (data, keep, last)
        if wanted is None or seen != (wanted.data, wanted.keep, wanted.last) \
                or parity != ingress.beat_parity(data):
            self.notes.append((self.bench.core_cycle, seen, wanted, parity))
        self.delivered += 1


def record(bench):
    """Turns the bench's scoreboard into a record and counts core_fault per core cycle."""
    bench.score.__class__ = IngressRecord
    bench.score.bench = bench
    bench.score.notes = []
    bench.fault_cycles = []

    async def watch():
        while True:
            await FallingEdge(bench.dut.clk)
            await Timer(3, unit="ps")
            if int(bench.dut.core_fault.value):
                bench.fault_cycles.append(bench.core_cycle)

    cocotb.start_soon(watch())


async def quiet(bench, core_cycles=60):
    """Waits until the source has sent everything and the packer's queue has emptied."""
    bench.pop_chance = 1.0
    bench.rows = ingress.ROWS_PLENTY
    await bench.until(lambda: bench.source.idle(), "the source's last beat")
    for _ in range(core_cycles):
        await FallingEdge(bench.dut.clk)


def storage_slot(crossing, data):
    for slot in range(8):
        entry = crossing.u_fifo.storage[slot]
        if int(entry.value) & DATA_MASK == data:
            return entry
    raise AssertionError("setup: the beat is in no FIFO entry")


def popped_last(bench, data):
    for entry_data, last, _ in bench.popped:
        if entry_data == data:
            return last
    raise AssertionError("setup: the beat never reached the packer's queue")


async def flip_in_port_register(dut, data, bit):
    """Flips a bit of the port register's entry while it holds the beat with TDATA `data`, before
    the entry is written into the FIFO."""
    crossing = dut.u_crossing
    for _ in range(400):
        await FallingEdge(dut.s_clk)
        await Timer(2, unit="ps")
        entry = int(crossing.port_entry_q.value)
        held = int(crossing.port_state_q.value) & ingress.ENTRY_VALID_BIT
        if held and entry & DATA_MASK == data:
            crossing.port_entry_q.value = entry ^ (1 << bit)
            return
    raise AssertionError("setup: the beat never waited in the port register")


async def ingress_marker_on_first_beat(dut):
    """The marker bit of the port register flips while it holds the first beat of a message. The
    core side drops the entry as a marker behind a closed message, and the control parity raises
    core_fault in the same cycle. The beat is lost with a fatal cause."""
    bench = await ingress.directed_start(dut, 80, SEED)
    record(bench)
    message = ingress.make_message(bench.rng, 4)
    bench.source.messages.append(message)
    await flip_in_port_register(dut, message[0].data, ENTRY_MARKER)
    await quiet(bench)
    delivered = [entry[0] for entry in bench.popped]
    assert delivered == [beat.data for beat in message[1:]], "the dropped beat was not lost alone"
    assert bench.fault_cycles, "the dropped beat raised no core_fault"
    first_after = bench.score.notes[0][0]
    assert bench.fault_cycles[0] <= first_after + 1, \
        f"core_fault in core cycle {bench.fault_cycles[0]}, beat 1 handed over in {first_after}"


async def ingress_data_bit(dut):
    """Bit 77 of TDATA flips in the port register while it holds a middle beat. The beat leaves
    the crossing with the parity formed at the port and no core_fault."""
    bench = await ingress.directed_start(dut, 80, SEED + 4)
    record(bench)
    message = ingress.make_message(bench.rng, 4)
    bench.source.messages.append(message)
    await flip_in_port_register(dut, message[2].data, 77)
    await quiet(bench)
    assert len(bench.score.notes) == 1, f"notes {bench.score.notes}"
    _, seen, wanted, parity = bench.score.notes[0]
    assert seen[0] == wanted.data ^ (1 << 77), "the flipped beat is not beat 2 with bit 77"
    assert parity == ingress.beat_parity(wanted.data), "the parity was not the one formed at the port"
    assert parity != ingress.beat_parity(seen[0])
    assert not bench.fault_cycles, "core_fault for a data bit"


async def ingress_data_bit_at_packer(dut):
    """As ingress_data_bit, judged at the packer's skid queue. The parity that reaches the
    sequencer must be the one formed at the port, so that its check catches the flipped bit."""
    bench = await ingress.directed_start(dut, 80, SEED + 6)
    message = ingress.make_message(bench.rng, 4)
    flipped = message[2].data ^ (1 << 77)
    queued = []

    async def watch_queue():
        while True:
            await FallingEdge(dut.clk)
            await Timer(3, unit="ps")
            if int(dut.head_valid.value) and int(dut.head_data.value) == flipped:
                queued.append(int(dut.entry_parity.value) & ((1 << 16) - 1))

    cocotb.start_soon(watch_queue())
    record(bench)
    bench.source.messages.append(message)
    await flip_in_port_register(dut, message[2].data, 77)
    await quiet(bench)
    assert queued, "setup: the flipped beat never reached the head of the packer's queue"
    if queued[0] != ingress.beat_parity(message[2].data):
        raise EscapedUpset(f"the packer's queue holds beat 2 with bit 77 flipped and parity "
                           f"{queued[0]:#06x}, formed from the flipped data, so the sequencer's "
                           f"check passes it")


async def ingress_fault_flag(dut):
    """The registered fault flips with nothing wrong. core_fault is high for one core cycle, a
    fatal cause without an error, and the traffic after it is intact."""
    bench = await ingress.directed_start(dut, 80, SEED + 1)
    record(bench)
    await FallingEdge(dut.clk)
    await Timer(2, unit="ps")
    dut.u_crossing.fault_q.value = 1
    for _ in range(12):
        await FallingEdge(dut.clk)
    assert len(bench.fault_cycles) == 1, f"core_fault in cycles {bench.fault_cycles}"
    message = ingress.make_message(bench.rng, 3)
    bench.source.messages.append(message)
    await quiet(bench)
    assert not bench.score.notes, f"beats changed: {bench.score.notes}"
    assert len(bench.fault_cycles) == 1


async def ingress_stored_tlast(dut):
    """TLAST of a middle beat flips in the FIFO while the packer waits for credit. The packer
    takes the beat with TLAST set, and core_fault rises by the cycle after it."""
    bench = await ingress.directed_start(dut, 80, SEED + 2)
    record(bench)
    crossing = dut.u_crossing
    bench.rows = 0
    message = ingress.make_message(bench.rng, 12)
    bench.source.messages.append(message)
    await bench.until(lambda: int(crossing.write_full.value)
                      and int(crossing.port_state_q.value) & ingress.ENTRY_VALID_BIT,
                      "a full FIFO")
    await FallingEdge(dut.clk)
    await Timer(2, unit="ps")
    entry = storage_slot(crossing, message[4].data)
    entry.value = int(entry.value) ^ (1 << ENTRY_LAST)
    flipped_at = bench.core_cycle
    bench.rows = ingress.ROWS_PLENTY
    await quiet(bench)
    assert len(bench.score.notes) == 1, f"notes {bench.score.notes}"
    cycle, seen, _, _ = bench.score.notes[0]
    assert seen[2] and seen[0] == message[4].data, "the flipped TLAST did not reach the packer"
    faults = [fault for fault in bench.fault_cycles if flipped_at <= fault <= cycle + 1]
    assert faults, f"no core_fault by cycle {cycle + 1}, faults {bench.fault_cycles}"


async def ingress_tlast_at_take(dut, window):
    """TLAST of a middle beat flips at the head in the core cycle in which the packer takes it.
    In the window case it lands late in that cycle, after the control parity tree has settled
    and before the packer's port register has, which the case models by holding the check at
    its settled value for that cycle."""
    bench = await ingress.directed_start(dut, 80, SEED + 3)
    record(bench)
    crossing = dut.u_crossing
    message = ingress.make_message(bench.rng, 8)
    bench.source.messages.append(message)
    for _ in range(400):
        await FallingEdge(dut.clk)
        await Timer(2, unit="ps")
        taken = int(dut.core_tvalid.value) and int(dut.core_tready.value)
        if taken and int(dut.core_tdata.value) == message[4].data:
            entry = storage_slot(crossing, message[4].data)
            entry.value = int(entry.value) ^ (1 << ENTRY_LAST)
            flipped_at = bench.core_cycle
            if window:
                await hold_for_one_cycle(crossing.head_bad, 0, dut.clk)
            break
    else:
        raise AssertionError("setup: beat 4 was never taken")
    await quiet(bench)
    last = popped_last(bench, message[4].data)
    faults = [fault for fault in bench.fault_cycles if flipped_at <= fault <= flipped_at + 1]
    assert last, "setup: the flipped TLAST did not reach the packer"
    if not faults:
        raise EscapedUpset("beat 4 of an 8-beat message reached the packer with TLAST set and "
                           "core_fault stayed low, so the message is split in two with good parity")


async def ingress_tlast_in_take_cycle(dut):
    await ingress_tlast_at_take(dut, window=False)


async def ingress_tlast_in_take_window(dut):
    await ingress_tlast_at_take(dut, window=True)


async def ingress_marker_at_take(dut, window):
    """The marker bit of the first beat of a message flips at the head in the core cycle in which
    the packer would take it. The core side drops the beat as a marker behind a closed message.
    In the window case the flip lands after the control parity tree has settled."""
    bench = await ingress.directed_start(dut, 80, SEED + 5)
    record(bench)
    crossing = dut.u_crossing
    message = ingress.make_message(bench.rng, 4)
    bench.source.messages.append(message)
    for _ in range(400):
        await FallingEdge(dut.clk)
        await Timer(2, unit="ps")
        taken = int(dut.core_tvalid.value) and int(dut.core_tready.value)
        if taken and int(dut.core_tdata.value) == message[0].data:
            entry = storage_slot(crossing, message[0].data)
            entry.value = int(entry.value) ^ (1 << ENTRY_MARKER)
            flipped_at = bench.core_cycle
            if window:
                await hold_for_one_cycle(crossing.head_bad, 0, dut.clk)
            break
    else:
        raise AssertionError("setup: beat 0 was never taken")
    await quiet(bench)
    delivered = [entry[0] for entry in bench.popped]
    assert delivered == [beat.data for beat in message[1:]], "setup: beat 0 was not dropped"
    faults = [fault for fault in bench.fault_cycles if flipped_at <= fault <= flipped_at + 1]
    if not faults:
        raise EscapedUpset("the first beat of a 4-beat message was dropped as a marker and "
                           "core_fault stayed low, so the packer sends the other three as a message")


async def ingress_marker_in_take_cycle(dut):
    await ingress_marker_at_take(dut, window=False)


async def ingress_marker_in_take_window(dut):
    await ingress_marker_at_take(dut, window=True)


# Ingress flops that no other upset run flips: the synchronizer stages of the FIFO pointers.
# Each flop flips at a falling edge of its own clock, before the bench samples the handshakes
# for the coming edge. A flip later in the cycle can complete a handshake that the bench has
# already judged as idle, which a scoreboard then reports as a lost beat.

def ingress_sync_stages(dut):
    fifo = dut.u_crossing.u_fifo
    stages = []
    for copy in range(COPIES):
        for sync, clock in ((fifo.g_copy[copy].u_write_sync, dut.clk),
                            (fifo.g_copy[copy].u_read_sync, dut.s_clk)):
            stages += [(sync.first_stage, clock), (sync.sync_out, clock)]
    return stages


async def ingress_pointer_synchronizers(dut, port_mhz):
    """One bit of one synchronizer stage of a FIFO pointer copy at a time, in traffic with port
    and core resets. The vote after the stages keeps every stream intact."""
    bench = ingress.Bench(dut, port_mhz, SEED + 10 + port_mhz)
    await bench.start()
    rng = random.Random(SEED + 20 + port_mhz)
    stages = ingress_sync_stages(dut)
    flips = []

    async def upsets():
        while True:
            await Timer(rng.randrange(150, 400) * 1000, unit="ps")
            stage, clock = rng.choice(stages)
            await FallingEdge(clock)
            flips.append(flip_bit(stage, rng))

    task = cocotb.start_soon(upsets())
    await ingress.random_traffic(bench, 3000)
    task.cancel()
    await bench.settle()
    assert len(flips) >= 40, f"only {len(flips)} flips"
    assert bench.score.delivered > 100


def register(case, label):
    for port_mhz in ingress.PORT_PERIODS_PS:
        async def test(dut, port_mhz=port_mhz):
            await case(dut, port_mhz)

        name = f"{case.__name__}_{label}_at_{port_mhz}"
        test.__name__ = test.__qualname__ = name
        test.__doc__ = case.__doc__
        globals()[name] = cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")(test)


register(ingress_pointer_synchronizers, "traffic")
for directed in (ingress_marker_on_first_beat, ingress_data_bit, ingress_data_bit_at_packer,
                 ingress_fault_flag, ingress_stored_tlast, ingress_tlast_in_take_cycle,
                 ingress_tlast_in_take_window, ingress_marker_in_take_cycle,
                 ingress_marker_in_take_window):
    globals()[directed.__name__ + "_case"] = cocotb.test(
        timeout_time=WATCHDOG_US, timeout_unit="us", name=directed.__name__)(directed)


# Egress

class EgressEscapes(egress.Scoreboard):
    """The egress scoreboard, whose failures name an upset that reached the port."""

    def beat(self, data, keep, last, user):
        try:
            super().beat(data, keep, last, user)
        except AssertionError as error:
            raise EscapedUpset(f"port beat: {error}") from None


async def egress_started(dut, seed, period_name, lengths=(1, 6)):
    bench = await egress.start(dut, seed, "80")
    await egress.restart(bench, period_name, lengths=lengths)
    bench.sb.__class__ = EgressEscapes
    return bench


def egress_targets(dut):
    """Voted flops and synchronizer stages of the egress crossing that the egress upset runs
    leave alone: the core's drop count copies, the stop flag's synchronizers, the bank pointers'
    synchronizers and every copy and synchronizer of the port flush."""
    core, port = dut.clk, dut.m_clk
    targets = [(getattr(dut.u_drops_counted, f"copy{copy}_q"), core) for copy in range(COPIES)]
    targets += [(dut.u_flush.core_copy, core), (dut.u_flush.port_copy, port)]
    for copy in range(COPIES):
        syncs = [(dut.g_copy[copy].u_stop_sync, core)]
        for bank in range(2):
            fifo = dut.g_bank[bank].u_fifo.g_copy[copy]
            syncs += [(fifo.u_write_sync, port), (fifo.u_read_sync, core)]
        flush = dut.u_flush.g_copy[copy]
        syncs += [(flush.u_starting_sync, port), (flush.u_request_sync, port),
                  (flush.u_grant_sync, port), (flush.u_done_sync, core)]
        for sync, clock in syncs:
            targets += [(sync.first_stage, clock), (sync.sync_out, clock)]
    return targets


async def egress_other_copies(dut):
    """One bit of one copy or synchronizer stage at a time, at 40, 80 and 160 MHz, in traffic
    with port resets that cut messages. Every row arrives once, every drop is counted once and
    the port never stops."""
    bench = await egress.start(dut, SEED + 30, "80")
    rng = random.Random(SEED + 31)
    targets = egress_targets(dut)
    flips = []

    async def upsets():
        while True:
            await Timer(rng.randrange(80, 250) * 1000, unit="ps")
            target, clock = rng.choice(targets)
            await FallingEdge(clock)
            flips.append(flip_bit(target, rng))

    for name in egress.PORT_PERIODS_PS:
        await egress.restart(bench, name, rows=400)
        bench.sb.__class__ = EgressEscapes
        bench.land_limit = 300
        task = cocotb.start_soon(upsets())
        for _ in range(4):
            await bench.port_cycles(bench.rng.randrange(60, 200))
            await bench.port_reset(bench.rng.randrange(1, 3))
        await bench.drain()
        task.cancel()
        assert bench.sb.expected_drops > 0, "no port reset cut a message"
        assert bench.stopped_cycles == 0, "a single upset stopped the port"
    assert len(flips) >= 60, f"only {len(flips)} flips"


async def egress_port_reset_status(dut):
    """The flop that takes m_rst_n for the status crossing flips, and then its first
    synchronizer stage. core_port_reset shows a port reset for a few core cycles, which only
    OUT_RESET of PORT_STATUS reads, and the rows are intact."""
    bench = await egress_started(dut, SEED + 40, "40")
    bench.land_limit = 60
    seen = []

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            seen.append(int(dut.core_port_reset.value))

    cocotb.start_soon(watch())
    # A flip of the port's flop lasts up to the next port edge, which the synchronizer's first
    # stage may miss, so each flop flips four times
    for handle, clock in ((dut.port_reset_held, dut.m_clk),
                          (dut.u_port_reset_sync.first_stage, dut.clk)):
        pulses = []
        for _ in range(4):
            await bench.port_cycles(20)
            await FallingEdge(clock)
            mark = len(seen)
            handle.value = int(handle.value) ^ 1
            await bench.core_cycles(12)
            pulses.append(sum(seen[mark:]))
        assert max(pulses) <= 4 and sum(pulses) > 0, \
            f"core_port_reset high for {pulses} core cycles after flips of {handle._name}"
    await bench.drain()


async def egress_row_bit_in_move_window(dut):
    """Bit 77 of the row behind the offered beat flips late in the port cycle in which the sink
    takes that beat, after the equality check has settled and before the select and correction
    into the output register have. The check is held at its settled value for that cycle."""
    bench = await egress_started(dut, SEED + 50, "80")
    first = await egress.offer_message(bench, 0, 3)
    await egress.in_take_cycle(bench)
    bench.flip_row(first + 1, 77)
    await hold_for_one_cycle(dut.u_port.syndrome_equal, 0b11, dut.m_clk)
    bench.ready_mode = "high"
    await bench.wait_until(lambda: bench.sb.taken() >= first + 3, 400, "the message")
    await bench.drain()


async def egress_last_at_drop(dut, window, last_row=False):
    """A port reset cuts an 8-row message after three beats, and TLAST of a row flips in the port
    cycle in which the drop reads it, the first row read after the reset or, with last_row, the
    message's TLAST row. Without the window the changed syndrome holds the read for a cycle and
    the row is corrected. In the window case the flip lands after the equality check has settled
    and before the drop flag's next value has, which the case models by holding the check at
    its settled value for that cycle."""
    bench = await egress_started(dut, SEED + 60, "80", lengths=(1, 8))
    first = await egress.offer_message(bench, 3, 8)
    bench.port_reset_left = 1
    port = dut.u_port
    for _ in range(60):
        await FallingEdge(dut.m_clk)
        await Timer(2, unit="ps")
        if not int(port.drop_read.value):
            continue
        bank = (int(port.state.value) >> STATE_BANK) & 1
        head = int(dut.g_bank[bank].u_fifo.read_data.value)
        index = (head >> (egress.ROW_DATA + egress.TAG_INDEX)) & 0xFFFF
        if last_row and index < first + 7:
            continue
        if not last_row and index >= first + 7:
            raise AssertionError(f"setup: the drop reached row {index} first")
        bank, slot = bench.slot_of(index)
        bench.flip(dut.g_bank[bank].u_fifo.storage[slot], ROW_LAST)
        if window:
            await hold_for_one_cycle(port.syndrome_equal, 0b11, dut.m_clk)
        break
    else:
        raise AssertionError("setup: the drop read no row")
    bench.ready_mode = "high"
    await bench.drain()


async def egress_last_in_drop_cycle(dut):
    await egress_last_at_drop(dut, window=False)


async def egress_last_in_drop_window(dut):
    await egress_last_at_drop(dut, window=True)


async def egress_last_row_in_drop_window(dut):
    await egress_last_at_drop(dut, window=True, last_row=True)


for directed in (egress_other_copies, egress_port_reset_status, egress_row_bit_in_move_window,
                 egress_last_in_drop_cycle, egress_last_in_drop_window,
                 egress_last_row_in_drop_window):
    globals()[directed.__name__ + "_case"] = cocotb.test(
        timeout_time=2 * WATCHDOG_US, timeout_unit="us", name=directed.__name__)(directed)


# pytest side

VLT = ["dv/tests/unit/ports/um_crossing_upsets.vlt"]
INGRESS_SOURCES = ["dv/checkers/um_reset_seen.sv", "dv/checkers/um_port_flush_checker.sv",
                   "dv/checkers/um_ingress_crossing_checker.sv",
                   "dv/tests/unit/ports/um_ingress_crossing_tb.sv"] + VLT
EGRESS_CHECKERS = ["dv/checkers/um_reset_seen.sv", "dv/checkers/um_port_flush_checker.sv"]
DEFINES = {"UM_SYNC_RANDOM_DELAY": 1}

# The FIFO checker compares every read with the entry as written, so it is left out wherever
# stored bits flip. The egress crossing's checker stops a run at a row that left out of order,
# which the window cases bring about, so they run without it and the scoreboard names the row.
INGRESS_CASES = [f"ingress_pointer_synchronizers_traffic_at_{port_mhz}"
                 for port_mhz in ingress.PORT_PERIODS_PS] + [
    "ingress_marker_on_first_beat",
    "ingress_data_bit",
    "ingress_data_bit_at_packer",
    "ingress_fault_flag",
    "ingress_stored_tlast",
    "ingress_tlast_in_take_cycle",
    "ingress_tlast_in_take_window",
    "ingress_marker_in_take_cycle",
    "ingress_marker_in_take_window",
]
EGRESS_CASES = ["egress_other_copies", "egress_port_reset_status", "egress_last_in_drop_cycle"]
EGRESS_WINDOW_CASES = ["egress_row_bit_in_move_window", "egress_last_in_drop_window",
                       "egress_last_row_in_drop_window"]

# Cases that fail because one upset gets past the crossing's checks, each with its reason
LISTED = {
    "ingress_data_bit_at_packer": (
        EscapedUpset,
        "the packer's port register forms the data parity from core_tdata and has no input for "
        "core_parity, so the parity formed at the port stops at the packer"),
    "ingress_tlast_in_take_window": (
        EscapedUpset,
        "the control parity reaches core_fault later than the FIFO head reaches the packer's "
        "port register, which then forms parity of its own over the flipped TLAST"),
    "ingress_marker_in_take_window": (
        EscapedUpset,
        "the marker bit reaches the read pointer copies as a drop sooner than the control "
        "parity reaches core_fault"),
    "egress_row_bit_in_move_window": (
        EscapedUpset,
        "the bank head reaches the output register through the select and the correction "
        "sooner than through the syndrome and the equality check"),
    "egress_last_in_drop_window": (
        EscapedUpset,
        "the head's TLAST reaches the drop flag through the select and the correction sooner "
        "than through the syndrome and the equality check"),
    "egress_last_row_in_drop_window": (
        EscapedUpset,
        "the head's TLAST reaches the drop flag through the select and the correction sooner "
        "than through the syndrome and the equality check"),
}


def case_param(name):
    if name in LISTED:
        failure, reason = LISTED[name]
        return pytest.param(name, marks=pytest.mark.xfail(raises=failure, strict=True,
                                                          reason=reason))
    return name


def listed(name):
    return LISTED[name][0] if name in LISTED else None


@pytest.mark.parametrize("case", [case_param(name) for name in INGRESS_CASES])
def test_ingress_crossing_upsets(case):
    run(name="ingress_crossing_upsets", toplevel="um_ingress_crossing_tb", rtl=ingress.RTL,
        sources=INGRESS_SOURCES, defines=DEFINES, testcase=case, shared=True,
        plusargs=["+um_ingress_upsets", "+um_port_flush_upsets"], listed=listed(case))


@pytest.mark.parametrize("case", [case_param(name) for name in EGRESS_CASES])
def test_egress_crossing_upsets(case):
    run(name="egress_crossing_upsets_checked", toplevel="um_egress_crossing",
        filelists=egress.RTL, sources=EGRESS_CHECKERS + ["dv/checkers/um_egress_crossing_checker.sv"]
        + VLT, defines=DEFINES, testcase=case, shared=True,
        plusargs=["+um_egress_crossing_upsets", "+um_port_flush_upsets"], listed=listed(case))


@pytest.mark.parametrize("case", [case_param(name) for name in EGRESS_WINDOW_CASES])
def test_egress_crossing_windows(case):
    run(name="egress_crossing_windows", toplevel="um_egress_crossing", filelists=egress.RTL,
        sources=EGRESS_CHECKERS + VLT, defines=DEFINES, testcase=case, shared=True,
        plusargs=["+um_port_flush_upsets"], listed=listed(case))
