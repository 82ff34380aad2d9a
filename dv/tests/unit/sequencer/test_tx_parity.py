"""Upsets of the transmit data in front of the CRC, with the packer and the sequencer together."""

import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from cocotb_run import run
from sequencer_model import (
    CRC_BYTE,
    FEC_BYTE,
    FLIT_PAYLOAD,
    MODE_FLITS,
    SEQ_SPACE,
    WIDTH_X4,
    Distributor,
    crc64_xz,
    header_fields,
    join_beats,
)

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "packer"))
from packer_model import FlitDecoder, Message, message_id  # noqa: E402

CLASSES = 4
BEAT_BITS = 256
KEEP_BITS = 32
BEAT_BYTES = 32
FLIT_BEATS = 8
PAYLOAD_BYTE = 6
PAYLOAD_DWORDS = 59
DWORD_BITS = 32
RECORD_BITS = 8
MAX_RECORDS = 15
RECORD_COUNT_BITS = 4
DATA_END_BITS = 6
# Head entry of a skid queue: dword count in the low bits of its info, slot in two bits
DWORD_COUNT_MASK = 0xF
SLOT_MASK = 0x3
DIRECTORY_TOP_BYTE = 241
WATCHDOG_US = 4000
SEED = 7301
# A flit is followed this long after its stored CRC before a case is judged
SETTLE_CYCLES = 120


class Source:
    """One class's messages back to back, 64 to 512 bytes."""

    def __init__(self, cls, rng):
        self.cls = cls
        self.rng = rng
        self.index = 0
        self.beats = []
        self.messages = []
        self.next_message()

    def next_message(self):
        message = Message(self.cls, self.index, 4 * self.rng.randint(16, 128), self.rng)
        self.index += 1
        self.messages.append(message)
        self.beats = list(message.beats)

    def current(self):
        return self.beats[0]

    def accepted(self):
        self.beats.pop(0)
        if not self.beats:
            self.next_message()


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.clock = None
        self.reset_state()

    def reset_state(self):
        self.cycle = 0
        self.sources = [Source(cls, random.Random(self.rng.getrandbits(32)))
                        for cls in range(CLASSES)]
        self.next_seq = self.rng.randrange(SEQ_SPACE)
        self.distributor = None
        self.out_beats = []
        self.sent = []
        self.write_beats = []
        self.writes = []
        self.crc_waiting = []
        self.alarm_cycles = []

    async def start(self):
        dut = self.dut
        if self.clock is None:
            dut.rst_n.value = 0
            self.clock = Clock(dut.clk, 10, unit="ns")
            self.clock.start()
        else:
            await FallingEdge(dut.clk)
        self.reset_state()
        dut.rst_n.value = 0
        dut.s_tvalid.value = 0
        dut.s_tdata.value = 0
        dut.s_tkeep.value = 0
        dut.s_tlast.value = 0
        dut.beat_ready.value = 0
        dut.next_seq.value = self.next_seq
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.distributor = Distributor(self.cycle + 3)

    async def step(self, upset=None):
        """One cycle. `upset` runs just after the falling edge and says whether it struck."""
        dut = self.dut
        await FallingEdge(dut.clk)
        struck = bool(upset and upset())
        valid = data = keep = last = 0
        for source in self.sources:
            beat = source.current()
            valid |= 1 << source.cls
            data |= beat[0] << (BEAT_BITS * source.cls)
            keep |= beat[1] << (KEEP_BITS * source.cls)
            last |= int(beat[2]) << source.cls
        dut.s_tvalid.value = valid
        dut.s_tdata.value = data
        dut.s_tkeep.value = keep
        dut.s_tlast.value = last
        ready = self.distributor.ready(self.cycle, MODE_FLITS, WIDTH_X4)
        dut.beat_ready.value = int(ready)
        dut.next_seq.value = self.next_seq

        await ReadOnly()
        tready = int(dut.s_tready.value)
        for source in self.sources:
            if tready >> source.cls & 1:
                source.accepted()
        if int(dut.transmit_state.value):
            self.alarm_cycles.append(self.cycle)
        if ready:
            self.distributor.took()
            if int(dut.beat_valid.value):
                self.take_beat()
        if int(dut.write_valid.value):
            self.write_beat()
        if int(dut.write_crc_valid.value):
            self.writes[self.crc_waiting.pop(0)]["crc"] = int(dut.write_crc.value)
        self.cycle += 1
        return struck

    def take_beat(self):
        dut = self.dut
        if int(dut.beat_first.value):
            self.out_beats = []
        self.out_beats.append(int(dut.beat_data.value))
        if int(dut.beat_last.value):
            flit = join_beats(self.out_beats)
            _, flit_type, _ = header_fields(flit)
            good = int.from_bytes(flit[CRC_BYTE:FEC_BYTE], "little") == crc64_xz(flit[:CRC_BYTE])
            self.sent.append({"type": flit_type, "good": good, "cycle": self.cycle})

    def write_beat(self):
        dut = self.dut
        if int(dut.write_first.value):
            self.write_beats = []
            self.next_seq = (self.next_seq + 1) % SEQ_SPACE
        self.write_beats.append(int(dut.write_data.value))
        if len(self.write_beats) == FLIT_BEATS:
            self.crc_waiting.append(len(self.writes))
            self.writes.append({"flit": join_beats(self.write_beats), "crc": None,
                                "cycle": self.cycle})

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def packer(self, name):
        return getattr(self.dut.u_packer.u_flit_buffer, name)

    def select(self, name):
        return getattr(self.dut.u_sequencer.u_select, name)

    async def settle(self, victim):
        """Run until the victim and two more payload flits have left and their CRCs are stored."""
        for _ in range(3000):
            payload = [flit for flit in self.sent if flit["type"] == FLIT_PAYLOAD]
            stored = [write for write in self.writes if write["crc"] is not None]
            if len(payload) > victim + 2 and len(stored) > victim + 2:
                break
            await self.step()
        await self.run(SETTLE_CYCLES)

    def judge(self, victim, upset_cycle, label):
        """Only the victim (payload flit number `victim`, or None) fails, and only it raises the
        alarm. The stored CRC of a victim never matches its stored data, so replays fail too.
        A victim of -1 is whichever payload flit fails first, and exactly one must."""
        payload = [flit for flit in self.sent if flit["type"] == FLIT_PAYLOAD]
        if victim == -1:
            failed = [number for number, flit in enumerate(payload) if not flit["good"]]
            assert failed, f"{label}: no payload flit failed the CRC"
            victim = failed[0]
        others = [flit for flit in self.sent if flit["type"] != FLIT_PAYLOAD]
        assert all(flit["good"] for flit in others), f"{label}: an idle flit left with a bad CRC"
        assert len(payload) >= 3, f"{label}: only {len(payload)} payload flits"
        for number, flit in enumerate(payload):
            expected = number != victim
            assert flit["good"] == expected, f"{label}: payload flit {number} good={flit['good']}"
        for number, write in enumerate(self.writes):
            if write["crc"] is None:
                continue
            matches = write["crc"] == crc64_xz(write["flit"][:CRC_BYTE])
            assert matches == (number != victim), f"{label}: stored CRC of flit {number}"
        if victim is None:
            assert not self.alarm_cycles, f"{label}: TRANSMIT_STATE without an upset"
        else:
            assert self.alarm_cycles, f"{label}: no TRANSMIT_STATE"
            assert self.alarm_cycles[0] > upset_cycle, f"{label}: alarm before the upset"
            assert self.alarm_cycles[-1] == self.cycle - 1, f"{label}: TRANSMIT_STATE not kept"


def flip(handle, bit):
    handle.value = int(handle.value) ^ (1 << bit)


async def flit_buffer_case(bench, label, locate):
    """Flip one bit of a closed flit in the packer's flit buffer before its first beat leaves.

    `locate(bench, buffer)` gives (signal name, bit), or None when this flit lacks the field."""
    await bench.start()
    await bench.run(200)
    state = {}

    def upset():
        buffer = int(bench.packer("out_buffer_q").value)
        complete = int(bench.packer("complete_q").value) >> buffer & 1
        if not complete or int(bench.packer("out_beat_q").value) != 0:
            return False
        target = locate(bench, buffer)
        if target is None:
            return False
        state["victim"] = len(bench.writes)
        state["cycle"] = bench.cycle
        flip(bench.packer(target[0]), target[1])
        return True

    for _ in range(3000):
        if await bench.step(upset=upset):
            break
    else:
        raise AssertionError(f"{label}: no flit had the field")
    await bench.settle(state["victim"])
    bench.judge(state["victim"], state["cycle"], label)


def payload_bit(beat, bit):
    """Flit bit `bit` of beat `beat` in the payload dwords, if the flit fills that dword."""

    def locate(bench, buffer):
        byte = beat * BEAT_BYTES + bit // 8
        dword, offset = divmod(byte - PAYLOAD_BYTE, 4)
        assert 0 <= dword < PAYLOAD_DWORDS
        data_end = int(bench.packer("data_end_q").value)
        if dword >= (data_end >> (DATA_END_BITS * buffer)) & ((1 << DATA_END_BITS) - 1):
            return None
        return "data_q", (buffer * PAYLOAD_DWORDS + dword) * DWORD_BITS + offset * 8 + bit % 8

    return locate


def record_bit(record, bit):
    def locate(bench, buffer):
        records = int(bench.packer("records_q").value)
        if record >= (records >> (RECORD_COUNT_BITS * buffer)) & ((1 << RECORD_COUNT_BITS) - 1):
            return None
        return "directory_q", (buffer * MAX_RECORDS + record) * RECORD_BITS + bit

    return locate


def layout_bit(name, width, bit):
    def locate(bench, buffer):
        return name, buffer * width + bit

    return locate

# (beat, bit) of the flit image. Payload dword 6 straddles beats 0 and 1 (bytes 30 to 33).
FLIT_BUFFER_DATA_BITS = [(0, 48), (0, 250), (1, 5), (2, 255), (3, 131), (5, 77), (6, 200),
                         (7, 100)]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def clean_traffic(dut):
    bench = Bench(dut, SEED)
    await bench.start()
    await bench.run(4000)
    bench.judge(None, 0, "clean")
    assert len(bench.writes) > 100, f"only {len(bench.writes)} packer flits"


@cocotb.test(timeout_time=WATCHDOG_US * 10, timeout_unit="us")
async def flit_buffer_data(dut):
    bench = Bench(dut, SEED + 1)
    for beat, bit in FLIT_BUFFER_DATA_BITS:
        await flit_buffer_case(bench, f"flit buffer beat {beat} bit {bit}", payload_bit(beat, bit))


@cocotb.test(timeout_time=WATCHDOG_US * 10, timeout_unit="us")
async def flit_buffer_directory(dut):
    bench = Bench(dut, SEED + 2)
    cases = [
        ("record 0 bit 0", record_bit(0, 0)),
        ("record 1 class bit", record_bit(1, 7)),
        ("record 2 bit 3", record_bit(2, 3)),
        ("record count bit 0", layout_bit("records_q", RECORD_COUNT_BITS, 0)),
        ("record count bit 3", layout_bit("records_q", RECORD_COUNT_BITS, 3)),
        ("data end bit 0", layout_bit("data_end_q", DATA_END_BITS, 0)),
        ("data end bit 4", layout_bit("data_end_q", DATA_END_BITS, 4)),
    ]
    for label, locate in cases:
        await flit_buffer_case(bench, label, locate)


# Fields of the flit buffer's plan register as (low bit, width), from the layout of plan_t
PLAN_VALID_BIT = 82
PLAN_FIELDS = {
    "buffer": (81, 1),
    "first_offset": (76, 3),
    "first_dwords": (72, 4),
    "write_start": (63, 6),
    "write_dwords": (58, 5),
    "record_count": (51, 3),
    "records": (19, 32),
    "patch": (18, 1),
    "patch_class": (12, 2),
    "close": (10, 1),
    "close_data_end": (0, 6),
}


def plan_field(plan, name):
    low, width = PLAN_FIELDS[name]
    return (plan >> low) & ((1 << width) - 1)


# (case, field, bit in the field, condition on the plan that is about to be executed)
PLAN_CASES = [
    ("write_start", "write_start", 0, lambda p: plan_field(p, "write_dwords") > 0),
    # Bits that are set, so the flip leaves dwords unwritten or cuts the data area short
    ("write_dwords", "write_dwords", 1, lambda p: plan_field(p, "write_dwords") & 2),
    ("first_offset", "first_offset", 0,
     lambda p: plan_field(p, "write_dwords") > 0 and plan_field(p, "first_dwords") > 1),
    ("buffer", "buffer", 0, lambda p: plan_field(p, "write_dwords") > 0),
    ("record", "records", 0, lambda p: plan_field(p, "record_count") > 0),
    ("record_count", "record_count", 0, lambda p: plan_field(p, "record_count") > 0),
    ("close", "close", 0, lambda p: plan_field(p, "close") == 0),
    ("data_end", "close_data_end", 0,
     lambda p: plan_field(p, "close") == 1 and plan_field(p, "close_data_end") & 1),
    ("patch_class", "patch_class", 0, lambda p: plan_field(p, "patch") == 1),
]


def check_accepted_streams(bench, label):
    """Decode the retry writes whose stored CRC matches, up to the first one that does not, as
    the far end would accept them. Each class must receive its messages in order and intact."""
    decoder = FlitDecoder()
    for write in bench.writes:
        if write["crc"] is None or write["crc"] != crc64_xz(write["flit"][:CRC_BYTE]):
            break
        flit = bytearray(write["flit"])
        # Sequence number, type, link control and CRC are the sequencer's, not the packer's
        flit[0] = 0
        flit[1] &= 0xF0
        flit[2:6] = bytes(4)
        flit[CRC_BYTE:] = bytes(len(flit) - CRC_BYTE)
        decoder.decode(bytes(flit))
    for source in bench.sources:
        for number, (status, dwords) in enumerate(decoder.delivered[source.cls]):
            ident = message_id(dwords)
            assert ident == (source.cls, number), f"{label}: class {source.cls} got {ident}"
            assert status == "ok", f"{label}: class {source.cls} message {number} aborted"
            assert dwords == source.messages[number].dwords, (
                f"{label}: class {source.cls} message {number} corrupted")


async def plan_case(bench, label, field, bit, condition):
    """Flip one bit of the plan that the flit buffer executes at the next edge."""
    await bench.start()
    await bench.run(200)
    state = {}

    def upset():
        handle = bench.packer("plan_q")
        plan = int(handle.value)
        if not (plan >> PLAN_VALID_BIT & 1) or not condition(plan):
            return False
        state["cycle"] = bench.cycle
        flip(handle, PLAN_FIELDS[field][0] + bit)
        return True

    for _ in range(3000):
        if await bench.step(upset=upset):
            break
    else:
        raise AssertionError(f"{label}: no plan had the field")
    await bench.run(600)
    check_accepted_streams(bench, label)

    # Every packer flit from the first failing one on is spoiled, and none before it
    payload = [flit for flit in bench.sent if flit["type"] == FLIT_PAYLOAD]
    others = [flit for flit in bench.sent if flit["type"] != FLIT_PAYLOAD]
    assert all(flit["good"] for flit in others), f"{label}: an idle flit left with a bad CRC"
    failed = [number for number, flit in enumerate(payload) if not flit["good"]]
    assert failed, f"{label}: no payload flit failed the CRC"
    first = failed[0]
    assert payload[first]["cycle"] > state["cycle"], f"{label}: a flit failed before the upset"
    assert failed == list(range(first, len(payload))), f"{label}: good flits after the fault"
    assert len(payload) - first >= 3, f"{label}: only {len(payload) - first} flits after the fault"
    for number, write in enumerate(bench.writes):
        if write["crc"] is None:
            continue
        matches = write["crc"] == crc64_xz(write["flit"][:CRC_BYTE])
        assert matches == (number < first), f"{label}: stored CRC of flit {number}"
    assert bench.alarm_cycles, f"{label}: no TRANSMIT_STATE"
    assert bench.alarm_cycles[0] > state["cycle"], f"{label}: alarm before the upset"
    assert bench.alarm_cycles[-1] == bench.cycle - 1, f"{label}: TRANSMIT_STATE not kept"


def plan_test(number, name, field, bit, condition):
    async def case(dut):
        bench = Bench(dut, SEED + 10 + number)
        await plan_case(bench, f"plan {name} bit {bit}", field, bit, condition)

    case.__name__ = case.__qualname__ = f"plan_{name}"
    return cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")(case)


PLAN_TESTS = []
for _number, (_name, _field, _bit, _condition) in enumerate(PLAN_CASES):
    PLAN_TESTS.append(f"plan_{_name}")
    globals()[PLAN_TESTS[-1]] = plan_test(_number, _name, _field, _bit, _condition)


async def hold_case(bench, beat, bit, label, detected=True):
    """Flip one bit of hold_data while it holds beat `beat` of a packer flit."""
    await bench.start()
    await bench.run(200)
    state = {}

    def upset():
        if not int(bench.select("hold_valid").value):
            return False
        if (int(bench.select("packer_count").value) - 1) % FLIT_BEATS != beat:
            return False
        state["victim"] = len(bench.writes) - int(beat == FLIT_BEATS - 1)
        state["cycle"] = bench.cycle
        flip(bench.select("hold_data"), bit)
        return True

    for _ in range(3000):
        if await bench.step(upset=upset):
            break
    else:
        raise AssertionError(f"{label}: no packer beat {beat}")
    await bench.settle(state["victim"])
    bench.judge(state["victim"] if detected else None, state["cycle"], label)


async def skid_case(bench, cls, bit, label):
    """Flip one bit in the top dword still to be sent of a class's head skid beat."""
    await bench.start()
    await bench.run(200)
    ingress = bench.dut.u_packer.g_ingress[cls].u_ingress
    state = {}

    def upset():
        if not int(ingress.queue_valid_q.value) & 1:
            return False
        dwords = int(ingress.queue_info_q.value) & DWORD_COUNT_MASK
        slot = int(ingress.queue_slot_q.value) & SLOT_MASK
        state["cycle"] = bench.cycle
        flip(ingress.slot_data_q, slot * BEAT_BITS + (dwords - 1) * DWORD_BITS + bit)
        return True

    for _ in range(3000):
        if await bench.step(upset=upset):
            break
    else:
        raise AssertionError(f"{label}: no beat in the skid queue")
    await bench.settle(len(bench.writes) + 4)
    bench.judge(-1, state["cycle"], label)


@cocotb.test(timeout_time=WATCHDOG_US * 10, timeout_unit="us")
async def skid_slots(dut):
    bench = Bench(dut, SEED + 5)
    for cls, bit in [(0, 0), (1, 31), (2, 16), (3, 9)]:
        await skid_case(bench, cls, bit, f"class {cls} skid bit {bit}")


# (beat, bit): a sequence number bit, a record count bit, then payload and directory bits.
# Bit 143 of beat 7 is the top bit of byte 241, the last byte under the CRC.
HOLD_DATA_BITS = [(0, 3), (0, 13), (0, 48), (1, 17), (3, 255), (4, 128), (6, 64), (7, 143)]


@cocotb.test(timeout_time=WATCHDOG_US * 10, timeout_unit="us")
async def hold_data(dut):
    bench = Bench(dut, SEED + 3)
    for beat, bit in HOLD_DATA_BITS:
        await hold_case(bench, beat, bit, f"hold_data beat {beat} bit {bit}")


@cocotb.test(timeout_time=WATCHDOG_US * 10, timeout_unit="us")
async def hold_data_cleared_fields(dut):
    # Link control and the CRC field are cleared on the way into the CRC, so these upsets do
    # no harm and must not raise the alarm
    bench = Bench(dut, SEED + 4)
    for beat, bit in [(0, 20), (0, 47), (7, 144), (7, 255)]:
        await hold_case(bench, beat, bit, f"hold_data beat {beat} bit {bit}", detected=False)


RTL = [
    "um_pkg.sv",
    "lib/um_vote_reg.sv",
    "if/um_axis_bank_if.sv",
    "if/um_credit_if.sv",
    "if/um_flit_if.sv",
    "if/um_link_status_if.sv",
    "if/um_retry_if.sv",
    "if/um_tx_lc_if.sv",
    "if/um_tx_beat_if.sv",
    "packer/um_packer_pkg.sv",
    "packer/um_packer_ingress.sv",
    "packer/um_packer_arbiter.sv",
    "packer/um_packer_flit_buffer.sv",
    "packer/um_msg_packer.sv",
    "sequencer/um_crc64_table_pkg.sv",
    "sequencer/um_crc64_pipe.sv",
    "sequencer/um_flit_select.sv",
    "sequencer/um_lc_merge.sv",
    "sequencer/um_sequencer.sv",
]
# The bound checkers are left out, because the sequencer's checker asserts that no parity
# error is ever seen
TESTBENCH = ["dv/tests/unit/sequencer/um_tx_parity_tb.sv"]


@pytest.mark.parametrize(
    "testcase",
    ["clean_traffic", "flit_buffer_data", "flit_buffer_directory", "hold_data",
     "hold_data_cleared_fields", "skid_slots"] + PLAN_TESTS,
)
def test_tx_parity(testcase):
    run(
        name="tx_parity",
        toplevel="um_tx_parity_tb",
        rtl=RTL,
        sources=TESTBENCH,
        testcase=testcase,
        shared=True,
    )


if __name__ == "__main__":
    pytest.main([__file__])
