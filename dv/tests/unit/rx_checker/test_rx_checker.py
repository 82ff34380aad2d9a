"""Receive checker unit tests against a cycle model of the receiver rules."""

import random
from collections import deque

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from cocotb_run import run
from rx_model import (
    BEATS,
    CRC_BYTE,
    FLIT_BYTES,
    LC_ACK,
    LC_GOBACK,
    LC_NAK,
    SEQ_SPACE,
    STATE_CHECK,
    STATE_RETRAIN,
    STATE_UP,
    TYPE_CONTROL,
    TYPE_IDLE,
    TYPE_PAYLOAD,
    TYPE_RESERVED,
    FarTransmitter,
    Received,
    ReceiverModel,
    corrupt,
    dist,
    make_flit,
    random_kind,
)

SEED = 6606
WATCHDOG_MS = 40
PACE = {4: 1, 2: 2, 1: 4}
WIDTH_CODE = {4: 3, 2: 2, 1: 1}
ROUND_TRIP = {4: 160, 2: 208, 1: 304}
RESULT_LATENCY = 3
LOOP_DELAY = 120
HOLD_SLOTS = 32
# The receive checker's share of the 3 cycles from link control chosen to beat 0 on the lanes.
# The sequencer's unit test measures the rest.
CHOICE_TO_OFFER = 2
FATAL_RECEIVE_STATE = 1 << 5

# um_events_t, most significant field first
EVENT_FIELDS = [
    ("lane_uncorrectable", 4),
    ("lane_corrected", 8),
    ("lane_block_error", 4),
    ("flit_sent", 1),
    ("flit_received", 1),
    ("flit_uncorrectable", 1),
    ("flit_crc_error", 1),
    ("flit_duplicate", 1),
    ("hold_overflow", 1),
    ("nak_sent", 1),
    ("goback_sent", 1),
    ("replay_selective", 1),
    ("replay_goback", 1),
    ("replay_timeout", 1),
    ("replay_escalation", 1),
    ("ack_nak_ignored", 1),
    ("protocol_error", 1),
    ("ingress_drop", 1),
    ("ingress_abort", 1),
    ("retry_discarded", 7),
    ("retrain", 1),
    ("degrade", 1),
    ("session_end", 1),
]


def split_events(value):
    fields = {}
    shift = sum(width for _, width in EVENT_FIELDS)
    for name, width in EVENT_FIELDS:
        shift -= width
        fields[name] = (value >> shift) & ((1 << width) - 1)
    return fields


def pack2(values):
    return sum((v & 3) << (2 * i) for i, v in enumerate(values))


def pack1(values):
    return sum((v & 1) << i for i, v in enumerate(values))


class Bench:
    """Plays the decoder, the hold buffer's release, the sequencer and the link manager."""

    def __init__(self, dut, seed, width=4, nak_timeout=512):
        self.dut = dut
        self.rng = random.Random(seed)
        self.width = width
        self.cycle = 0
        self.nak_timeout = nak_timeout
        self.model = ReceiverModel(ROUND_TRIP[width], nak_timeout)
        self.state = STATE_UP
        self.rx_enable = 1
        self.retrain_cycles = set()
        self.session_end_cycles = set()
        self.release = 0
        self.release_busy_until = 0
        self.release_stall = 0.0
        self.stored = set()
        self.write_active = None
        self.raw_schedule = {}
        self.results = {}
        self.v1 = {}
        self.next_raw = 4
        self.flit_index = 0
        self.consumed = {}
        self.decoder = deque()
        self.expected_reports = {}
        self.expected_writes = deque()
        self.expected_lc_events = {}
        self.take_rate = 0.0
        self.last_taken = -100
        self.taken = 0
        self.reported = 0
        self.taken_log = []
        self.sequencer_offer = (LC_ACK, SEQ_SPACE - 1)
        self.drops = []
        self.retrains = []
        self.writes = []
        self.reports = []
        self.far = None
        self.far_inbox = {}
        self.errors = 0.0
        self.traffic = 0.9
        self.fault_allowed = False

    # Inputs

    async def start(self, clock=True):
        if clock:
            self.dut.rst_n.value = 0
            self.idle_inputs()
            await Timer(1, unit="ns")
            Clock(self.dut.clk, 10, unit="ns").start()
        else:
            await FallingEdge(self.dut.clk)
            self.dut.rst_n.value = 0
            self.idle_inputs()
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def idle_inputs(self):
        dut = self.dut
        dut.raw_valid.value = 0
        dut.raw_data.value = 0
        dut.raw_first.value = 0
        dut.raw_last.value = 0
        dut.result_valid.value = 0
        dut.result_fixed.value = 0
        dut.result_position.value = 0
        dut.result_value.value = 0
        dut.result_uncorrectable.value = 0
        dut.result_lane_corrected.value = 0
        dut.result_header.value = 0
        dut.result_directory.value = 0
        dut.beat_valid.value = 0
        dut.beat_data.value = 0
        dut.beat_first.value = 0
        dut.beat_last.value = 0
        dut.release_seq.value = 0
        dut.slot_valid.value = 0
        dut.release_active.value = 0
        dut.hold_empty.value = 1
        dut.tx_lc_taken.value = 0
        dut.link_state.value = STATE_UP
        dut.rx_width.value = WIDTH_CODE[self.width]
        dut.rx_enable.value = 1
        dut.retrain.value = 0
        dut.session_end.value = 0
        dut.nak_retry_timeout.value = self.nak_timeout
        dut.round_trip_x4.value = ROUND_TRIP[4]
        dut.round_trip_x2.value = ROUND_TRIP[2]
        dut.round_trip_x1.value = ROUND_TRIP[1]

    def send(self, received, gap=0):
        """Schedule one flit slot's raw beats at the pace of the width."""
        pace = PACE[self.width]
        start = max(self.next_raw, self.cycle + 1) + gap
        index = self.flit_index
        self.flit_index += 1
        received.index = index
        self.consumed[index] = 0
        for beat in range(BEATS):
            self.raw_schedule[start + pace * beat] = (received, beat)
        last = start + pace * (BEATS - 1)
        self.results[last + RESULT_LATENCY] = received
        self.next_raw = last + pace
        return last

    def drive(self):
        dut = self.dut
        c = self.cycle
        raw = self.raw_schedule.get(c)
        if raw:
            received, beat = raw
            dut.raw_valid.value = 1
            dut.raw_data.value = received.beat(received.raw, beat)
            dut.raw_first.value = int(beat == 0)
            dut.raw_last.value = int(beat == BEATS - 1)
        else:
            dut.raw_valid.value = 0
            dut.raw_first.value = 0
            dut.raw_last.value = 0
        result = self.results.get(c)
        if result:
            self.decoder.append([result, 0])
            fixed, position, value = result.result_fields()
            dut.result_valid.value = 1
            dut.result_fixed.value = fixed[0] | fixed[1] << 1 | fixed[2] << 2
            dut.result_position.value = position[0] | position[1] << 8 | position[2] << 16
            dut.result_value.value = value[0] | value[1] << 8 | value[2] << 16
            dut.result_uncorrectable.value = int(result.uncorrectable)
            dut.result_lane_corrected.value = pack2(result.lanes)
            dut.result_header.value = int.from_bytes(result.corrected[0:6], "little")
            dut.result_directory.value = sum(d << (8 * r) for r, d in enumerate(result.directory))
        else:
            dut.result_valid.value = 0
        if self.decoder:
            head, beat = self.decoder[0]
            dut.beat_valid.value = 1
            dut.beat_data.value = head.beat(head.corrected, beat)
            dut.beat_first.value = int(beat == 0)
            dut.beat_last.value = int(beat == BEATS - 1)
        else:
            dut.beat_valid.value = 0
        # Beat 0 leaves in this cycle, and the sequencer reports it in the next
        self.reported = self.taken
        self.taken = 0
        if (
            self.state == STATE_UP
            and c - self.last_taken >= 8
            and self.rng.random() < self.take_rate
        ):
            self.taken = 1
            self.last_taken = c
        dut.tx_lc_taken.value = self.reported
        dut.release_seq.value = self.release
        dut.slot_valid.value = sum(1 << (seq % HOLD_SLOTS) for seq in self.stored)
        dut.release_active.value = 0
        dut.hold_empty.value = int(not self.stored and self.write_active is None)
        dut.link_state.value = self.state
        dut.rx_enable.value = self.rx_enable
        dut.retrain.value = int(c in self.retrain_cycles)
        dut.session_end.value = int(c in self.session_end_cycles)

    # Outputs and the model

    def check(self):
        dut = self.dut
        c = self.cycle
        retrain = c in self.retrain_cycles
        session_end = c in self.session_end_cycles

        # Decoder beats taken
        if self.decoder and int(dut.beat_ready.value):
            entry = self.decoder[0]
            self.consumed[entry[0].index] += 1
            entry[1] += 1
            if entry[1] == BEATS:
                self.decoder.popleft()
        raw = self.raw_schedule.get(c)
        if raw:
            received, beat = raw
            earlier = received.index - 2
            if earlier in self.consumed:
                assert self.consumed[earlier] > beat, (
                    f"cycle {c}: beat {beat} of flit {earlier} not taken before flit "
                    f"{received.index} overwrites it"
                )

        # Hold writes
        write_valid = int(dut.write_valid.value)
        if self.expected_writes and self.expected_writes[0][0] + BEATS <= c:
            raise AssertionError(f"cycle {c}: hold write of seq {self.expected_writes[0][1].seq} missing")
        expected = None
        if self.expected_writes and self.expected_writes[0][0] <= c:
            expected = self.expected_writes[0]
        if expected:
            start, received = expected
            beat = c - start
            assert write_valid, f"cycle {c}: hold write beat {beat} of seq {received.seq} missing"
            assert int(dut.write_first.value) == int(beat == 0)
            assert int(dut.write_last.value) == int(beat == BEATS - 1)
            assert int(dut.write_seq.value) == received.seq
            assert int(dut.write_data.value) == received.beat(received.corrected, beat), (
                f"cycle {c}: beat {beat} of seq {received.seq} corrupted"
            )
            if beat == 0:
                assert int(dut.write_record_count.value) == received.records
                directory = int(dut.write_directory.value)
                for r in range(15):
                    assert (directory >> (8 * r)) & 0xFF == received.directory[r]
                self.write_active = received.seq
            if beat == BEATS - 1:
                self.expected_writes.popleft()
                self.writes.append(received.seq)
                self.stored.add(received.seq)
                self.write_active = None
        else:
            assert not write_valid, f"cycle {c}: unexpected hold write"

        # Verdict outputs
        report = self.expected_reports.pop(c, None)
        events = split_events(int(dut.events.value))
        got = {
            "good_control": int(dut.good_control.value),
            "good_traffic": int(dut.good_traffic.value),
            "bad_flit": int(dut.bad_flit.value),
            "corrected_valid": int(dut.corrected_valid.value),
            "lane_corrected": int(dut.lane_corrected.value),
            "lane_uncorrectable": events["lane_uncorrectable"],
            "received": events["flit_received"],
            "uncorrectable": events["flit_uncorrectable"],
            "crc_error": events["flit_crc_error"],
            "duplicate": events["flit_duplicate"],
            "hold_overflow": events["hold_overflow"],
            "protocol_error": events["protocol_error"],
            "rx_lc": int(dut.rx_lc_link_ctrl.value) if int(dut.rx_lc_valid.value) else None,
        }
        want = {key: 0 for key in got}
        want["rx_lc"] = None
        if report:
            want.update(report)
            want["lane_corrected"] = pack2(report["lane_corrected"])
            want["lane_uncorrectable"] = pack1(report["lane_uncorrectable"])
            self.reports.append(report)
        assert got == want, f"cycle {c}: verdict outputs {got} expected {want}"
        assert events["lane_corrected"] == want["lane_corrected"]
        lc_event = self.expected_lc_events.pop(c, (0, 0))
        assert (events["nak_sent"], events["goback_sent"]) == lc_event, f"cycle {c}: lc events"
        others = {k: v for k, v in events.items() if k not in (
            "lane_corrected", "lane_uncorrectable", "flit_received", "flit_uncorrectable", "flit_crc_error",
            "flit_duplicate", "hold_overflow", "protocol_error", "nak_sent", "goback_sent")}
        assert not any(others.values()), f"cycle {c}: foreign event fields {others}"

        # State and link control
        assert int(dut.expected_seq.value) == self.model.E, (
            f"cycle {c}: E {int(dut.expected_seq.value)} expected {self.model.E}"
        )
        offer = (int(dut.tx_lc_kind.value), int(dut.tx_lc_seq.value))
        assert offer == self.model.offer, f"cycle {c}: tx_lc {offer} expected {self.model.offer}"
        # The sequencer places the choice it registered in the cycle before
        sent = self.sequencer_offer
        self.sequencer_offer = offer
        if self.taken:
            self.taken_log.append((c, sent))
            self.expected_lc_events[c + 2] = (int(sent[0] == LC_NAK), int(sent[0] == LC_GOBACK))
            if self.far is not None:
                self.far_inbox.setdefault(c + LOOP_DELAY, []).append(sent)

        # Drop and restart
        if int(dut.drop_beyond_gap.value):
            assert self.write_active is None or (expected and expected[0] == c), (
                f"cycle {c}: drop while a flit is written"
            )
            self.drops.append(c)
            self.stored = {s for s in self.stored if dist(s, self.release) < dist(self.model.E, self.release)}
        assert int(dut.session_restart.value) == int(session_end)
        if not self.fault_allowed:
            assert int(dut.fatal.value) == 0, f"cycle {c}: receive state fault"

        # Result to V1
        result = self.results.get(c)
        if result:
            judged = self.rx_enable and not retrain and not session_end
            self.v1[c + 1] = (result, judged, self.state == STATE_UP)

        # Model
        flit = self.v1.pop(c, None)
        _, report, write = self.model.step(
            c,
            self.state == STATE_UP,
            self.reported,
            flit,
            self.release,
            retrain,
            session_end,
            bool(int(dut.fatal.value) & FATAL_RECEIVE_STATE),
        )
        if report:
            self.expected_reports[c + 1] = report
        if write:
            self.expected_writes.append((c + 1, flit[0]))
        if retrain:
            self.retrains.append(c)
        if session_end:
            self.release = 0

        # Hold buffer release, one flit per flit time, sometimes stalled
        if c >= self.release_busy_until and self.release in self.stored:
            if self.rng.random() >= self.release_stall:
                self.stored.discard(self.release)
                self.release = (self.release + 1) % SEQ_SPACE
                self.release_busy_until = c + BEATS

    async def tick(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.drive()
        await ReadOnly()
        self.check()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.tick()

    async def drain(self):
        """Run until every scheduled flit has been judged and written."""
        limit = max([self.cycle] + list(self.results)) + 400
        while (
            self.decoder
            or self.expected_writes
            or any(c >= self.cycle for c in self.results)
            or self.v1
        ):
            await self.tick()
            assert self.cycle < limit, "flits never drained"
        await self.run(4)

    # Closed loop with a far transmitter

    async def closed_loop(self, slots, error_rate, traffic=0.9):
        if self.far is None:
            self.far = FarTransmitter(self.rng, start=self.model.E)
        for _ in range(slots):
            while self.next_raw > self.cycle + 1:
                await self.tick()
                for offer in self.far_inbox.pop(self.cycle, []):
                    self.far.receive(*offer)
            flit_type, seq = self.far.next_flit(self.rng.random() < traffic)
            good = make_flit(self.rng, flit_type, seq, LC_ACK, self.rng.randrange(SEQ_SPACE))
            self.send(corrupt(self.rng, good, random_kind(self.rng, error_rate)))


async def started(dut, seed, width=4, nak_timeout=512, clock=True):
    bench = Bench(dut, seed, width, nak_timeout)
    await bench.start(clock)
    return bench


def flit(bench, flit_type, seq, kind="clean", records=None):
    good = make_flit(bench.rng, flit_type, seq, LC_ACK, bench.rng.randrange(SEQ_SPACE), records)
    return corrupt(bench.rng, good, kind)


def taken_kinds(bench, since=0):
    return [offer for cycle, offer in bench.taken_log if cycle >= since]


# Tests


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def first_cycle_and_in_order(dut):
    """A flit whose first raw beat comes in the first cycle after reset; then in-order traffic."""
    bench = Bench(dut, SEED)
    dut.rst_n.value = 0
    bench.idle_inputs()
    await Timer(1, unit="ns")
    Clock(dut.clk, 10, unit="ns").start()
    for _ in range(2):
        await FallingEdge(dut.clk)
    bench.next_raw = 1
    bench.send(flit(bench, TYPE_PAYLOAD, 0))
    dut.rst_n.value = 1
    bench.cycle = 0
    bench.take_rate = 0.3
    seq = 1
    for index in range(40):
        kind = bench.rng.choice(["clean", "fixed"])
        if index % 5 == 4:
            bench.send(flit(bench, TYPE_IDLE, seq, kind))
        else:
            bench.send(flit(bench, TYPE_PAYLOAD, seq, kind))
            seq += 1
    await bench.drain()
    assert bench.writes[:2] == [0, 1]
    assert bench.model.E == len(bench.writes)
    assert any(kind == LC_ACK for _, (kind, _) in bench.taken_log)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def crc_fixup_every_position(dut):
    """Corrections at every flit byte, good and missed, against the Python CRC."""
    bench = await started(dut, SEED + 1)
    bench.state = STATE_CHECK
    rng = bench.rng
    good_count = bad_count = 0
    for position in range(FLIT_BYTES):
        good = make_flit(rng, TYPE_CONTROL, 0)
        others = [p for p in (rng.randrange(c, FLIT_BYTES, 3) for c in range(3)) if p % 3 != position % 3]
        corrections = [(position, rng.randrange(1, 256))] + [(p, rng.randrange(1, 256)) for p in others]
        bench.send(Received(good, corrections))
        missed = [(rng.randrange(CRC_BYTE + 8), rng.randrange(1, 256))]
        bench.send(Received(good, corrections, missed))
        # a correction the decoder got wrong: right place, wrong value
        wrong = [(position, 0x5A)]
        received = Received(good, [(position, 0x3C)], wrong)
        bench.send(received)
        good_count += 1
        bad_count += 1 + int(position < CRC_BYTE + 8)
    await bench.drain()
    goods = sum(r["good_control"] for r in bench.reports)
    bads = sum(r["crc_error"] for r in bench.reports)
    assert goods == good_count + (FLIT_BYTES - CRC_BYTE - 8), (goods, good_count)
    assert bads == bad_count, (bads, bad_count)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def gap_naks_and_acks(dut):
    """Lost flits: one NAK per missing number, ACK at least every third flit, release of the gap."""
    bench = await started(dut, SEED + 2)
    bench.take_rate = 1.0
    for seq in range(4):
        bench.send(flit(bench, TYPE_PAYLOAD, seq))
    # 4, 5 and 6 lost in the channel as bad flits, 7 to 12 held
    for _ in range(3):
        bench.send(flit(bench, TYPE_PAYLOAD, 4, "unc"))
    for seq in range(7, 13):
        bench.send(flit(bench, TYPE_PAYLOAD, seq))
    await bench.run(200)
    naks = [seq for kind, seq in taken_kinds(bench) if kind == LC_NAK]
    assert len(naks) == len(set(naks)), f"NAK sent twice: {naks}"
    assert {4, 5, 6} <= set(naks)
    kinds = [kind for kind, _ in taken_kinds(bench)]
    for index in range(2, len(kinds)):
        assert not (kinds[index] != LC_ACK and kinds[index - 1] != LC_ACK and kinds[index - 2] != LC_ACK), kinds
    for seq in (4, 5, 6):
        bench.send(flit(bench, TYPE_PAYLOAD, seq))
    await bench.drain()
    assert bench.model.E == 13
    assert bench.writes == list(range(4)) + list(range(7, 13)) + [4, 5, 6]


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def bad_flit_rule_and_renak(dut):
    """The k-th bad flit NAKs H + k - 1; a bad flit a round trip after E's NAK NAKs E again."""
    bench = await started(dut, SEED + 3, nak_timeout=4000)
    bench.take_rate = 1.0
    for seq in range(3):
        bench.send(flit(bench, TYPE_PAYLOAD, seq))
    for _ in range(4):
        bench.send(flit(bench, TYPE_PAYLOAD, 3, "crc"))
    await bench.run(120)
    naks = [seq for kind, seq in taken_kinds(bench) if kind == LC_NAK]
    assert naks == [3, 4, 5, 6], naks
    since = bench.cycle
    await bench.run(ROUND_TRIP[4])
    bench.send(flit(bench, TYPE_PAYLOAD, 3, "unc"))
    await bench.run(80)
    again = [seq for kind, seq in taken_kinds(bench, since) if kind == LC_NAK]
    assert again == [3], again
    for seq in range(3, 8):
        bench.send(flit(bench, TYPE_PAYLOAD, seq))
    await bench.drain()
    assert bench.model.E == 8


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def nak_retry_timer(dut):
    """The NAK retry timer NAKs E again while the gap stays open."""
    bench = await started(dut, SEED + 4, nak_timeout=300)
    bench.take_rate = 1.0
    bench.send(flit(bench, TYPE_PAYLOAD, 0))
    bench.send(flit(bench, TYPE_PAYLOAD, 2))
    await bench.run(1000)
    naks = [seq for kind, seq in taken_kinds(bench) if kind == LC_NAK]
    assert naks.count(1) == 4, naks
    bench.send(flit(bench, TYPE_PAYLOAD, 1))
    await bench.drain()
    since = bench.cycle
    await bench.run(700)
    assert not [s for k, s in taken_kinds(bench, since) if k == LC_NAK]


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def goback_restarts_nak_timer(dut):
    """A go-back NAK of E restarts the NAK retry timer like a selective NAK of E.

    Flit 3 is lost and NAKed, 4 to 34 are held, and 35 overflows the hold buffer 256 cycles later,
    which raises a go-back NAK of 3. Only idle flits follow, so 3 stays missing. The next NAK of 3
    must come one time-out (512 cycles) after the go-back, not after the selective NAK."""
    bench = await started(dut, SEED + 35)
    bench.take_rate = 1.0
    lost = 3
    for seq in range(lost):
        bench.send(flit(bench, TYPE_PAYLOAD, seq))
    bench.send(flit(bench, TYPE_PAYLOAD, lost, "unc"))
    for seq in range(lost + 1, lost + HOLD_SLOTS + 1):
        bench.send(flit(bench, TYPE_PAYLOAD, seq))
    for _ in range(200):
        bench.send(flit(bench, TYPE_IDLE, lost + HOLD_SLOTS + 1))

    # Cycles in which each link control of the lost flit is first offered
    offered = []
    previous = None
    while bench.v1 or any(c >= bench.cycle for c in bench.results):
        await bench.tick()
        offer = (int(dut.tx_lc_kind.value), int(dut.tx_lc_seq.value))
        if offer != previous and offer[0] in (LC_NAK, LC_GOBACK) and offer[1] == lost:
            offered.append((bench.cycle, offer[0]))
        previous = offer
    kinds = [kind for _, kind in offered]
    assert kinds[:3] == [LC_NAK, LC_GOBACK, LC_NAK], offered
    goback_at = offered[1][0]
    renak_at = offered[2][0]
    assert goback_at - offered[0][0] >= 8 * HOLD_SLOTS, offered
    assert 512 <= renak_at - goback_at <= 512 + BEATS, (
        f"NAK of {lost} offered {renak_at - goback_at} cycles after its go-back NAK")
    assert bench.model.E == lost


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def taken_report_meets_renak(dut):
    """The retry timer NAKs E again in the cycle a NAK of E leaves, which the late report must keep."""
    for timeout in (7, 9):
        bench = await started(dut, SEED + 30 + timeout, nak_timeout=timeout, clock=timeout == 7)
        bench.take_rate = 1.0
        bench.send(flit(bench, TYPE_PAYLOAD, 0))
        bench.send(flit(bench, TYPE_PAYLOAD, 2))
        await bench.drain()
        await bench.run(300)
        naks = [seq for kind, seq in taken_kinds(bench) if kind == LC_NAK]
        assert naks and set(naks) == {1}, naks
        bench.send(flit(bench, TYPE_PAYLOAD, 1))
        await bench.drain()
        assert bench.model.E == 3


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def taken_report_after_retrain(dut):
    """A NAK leaves in the cycle of a retrain, so its late report must not count in the history."""
    bench = await started(dut, SEED + 33)
    bench.take_rate = 1.0
    bench.last_taken = 1 << 30
    bench.send(flit(bench, TYPE_PAYLOAD, 0))
    bench.send(flit(bench, TYPE_PAYLOAD, 3))
    await bench.drain()
    assert bench.model.offer == (LC_NAK, 1)

    # Flit 5 is judged three cycles after the retrain and queues NAKs of 1 to 4 again
    bench.send(flit(bench, TYPE_PAYLOAD, 5))
    judged_at = max(bench.results) + 1
    retrain_at = judged_at - 3
    assert retrain_at > bench.cycle + 1
    bench.retrain_cycles.add(retrain_at)
    bench.last_taken = retrain_at - 8
    await bench.drain()
    await bench.run(40)
    kinds = taken_kinds(bench, retrain_at)
    assert kinds[:4] == [(LC_NAK, 1), (LC_NAK, 1), (LC_NAK, 2), (LC_ACK, 0)], kinds
    for seq in range(1, 5):
        bench.send(flit(bench, TYPE_PAYLOAD, seq))
    await bench.drain()
    assert bench.model.E == 6


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def choice_to_offer(dut):
    """Cycles from a move of the receiver state to the changed link control offer.

    A taken report moves the state at the end of its own cycle, and a verdict at the end of the
    cycle before its outputs and the new E are shown. Every change of the offer within five
    cycles of an event with no other event four cycles either side is measured."""
    bench = await started(dut, SEED + 34, nak_timeout=4000)
    trace = []

    async def watch(cycles):
        for _ in range(cycles):
            await bench.tick()
            verdict = int(dut.good_traffic.value) | int(dut.good_control.value) | int(dut.bad_flit.value)
            trace.append({
                "cycle": bench.cycle,
                "offer": (int(dut.tx_lc_kind.value), int(dut.tx_lc_seq.value)),
                "expected": int(dut.expected_seq.value),
                "report": bench.reported,
                "verdict": verdict,
            })

    # NAKs of 4, 5 and 6 queued behind three bad flits, with 7 to 12 held, then taken one by one
    for seq in range(4):
        bench.send(flit(bench, TYPE_PAYLOAD, seq))
    for _ in range(3):
        bench.send(flit(bench, TYPE_PAYLOAD, 4, "unc"))
    for seq in range(7, 13):
        bench.send(flit(bench, TYPE_PAYLOAD, seq))
    await watch(max(bench.results) - bench.cycle + 10)
    assert bench.model.offer == (LC_NAK, 4), bench.model.offer
    bench.take_rate = 1.0
    await watch(60)
    assert not bench.model.pending, bench.model.pending

    # The gap filled, so E moves over the held flits
    bench.take_rate = 0.0
    for seq in (4, 5, 6):
        bench.send(flit(bench, TYPE_PAYLOAD, seq))
    await watch(max(bench.results) - bench.cycle + 10)
    await bench.drain()
    assert bench.model.E == 13

    events = {}
    for before, now in zip(trace, trace[1:]):
        if now["report"]:
            events[now["cycle"]] = "report"
        if now["verdict"] or now["expected"] != before["expected"]:
            events[now["cycle"] - 1] = "verdict"
    changes = [now["cycle"] for before, now in zip(trace, trace[1:]) if now["offer"] != before["offer"]]
    measured = {"report": [], "verdict": []}
    for cycle, kind in events.items():
        if any(other != cycle and abs(other - cycle) <= 4 for other in events):
            continue
        later = [change for change in changes if cycle < change <= cycle + 5]
        if later:
            measured[kind].append(later[0] - cycle)
    dut._log.info(f"state move to changed offer: {measured}")
    assert len(measured["report"]) >= 3 and len(measured["verdict"]) >= 4, measured
    cycles = set(measured["report"]) | set(measured["verdict"])
    assert len(cycles) == 1 and max(cycles) <= CHOICE_TO_OFFER, measured


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def goback_once_per_expected(dut):
    """A stalled release fills the hold window; the overflow sends one go-back per E."""
    bench = await started(dut, SEED + 5)
    bench.take_rate = 1.0
    bench.release_stall = 1.0
    for seq in range(40):
        bench.send(flit(bench, TYPE_PAYLOAD, seq))
    bench.send(flit(bench, TYPE_IDLE, 60))
    await bench.drain()
    await bench.run(60)
    gobacks = [seq for kind, seq in taken_kinds(bench) if kind == LC_GOBACK]
    assert gobacks == [32], gobacks
    assert sum(r["hold_overflow"] for r in bench.reports) == 8
    bench.release_stall = 0.0
    await bench.run(300)
    for seq in range(32, 36):
        bench.send(flit(bench, TYPE_PAYLOAD, seq))
    bench.send(flit(bench, TYPE_PAYLOAD, 70))
    await bench.drain()
    await bench.run(60)
    gobacks = [seq for kind, seq in taken_kinds(bench) if kind == LC_GOBACK]
    assert gobacks == [32, 36], gobacks


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def idle_marks_and_control(dut):
    """A good idle clears marks at or after its number; control flits in check; reserved type."""
    bench = await started(dut, SEED + 6)
    bench.take_rate = 0.0
    bench.state = STATE_CHECK
    bench.send(flit(bench, TYPE_CONTROL, 0))
    bench.send(flit(bench, TYPE_CONTROL, 0, "unc"))
    bench.send(flit(bench, TYPE_RESERVED, 0))
    await bench.drain()
    assert [r["protocol_error"] for r in bench.reports] == [0, 0, 1]
    bench.state = STATE_UP
    bench.send(flit(bench, TYPE_IDLE, 0))
    for _ in range(3):
        bench.send(flit(bench, TYPE_IDLE, 0, "crc"))
    await bench.drain()
    assert set(bench.model.marks) == {0, 1, 2}
    bench.send(flit(bench, TYPE_IDLE, 1))
    await bench.drain()
    assert set(bench.model.marks) == {0}
    bench.send(flit(bench, TYPE_CONTROL, 0))
    bench.send(flit(bench, TYPE_PAYLOAD, 0))
    await bench.drain()
    assert bench.model.E == 1 and not bench.model.marks


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def lane_charge_on_rejected_flits(dut):
    """Rejected flits charge the lanes with a corrected byte, in check and up, of every type."""
    bench = await started(dut, SEED + 9)
    bench.take_rate = 0.5

    def slot(flit_type, seq, kind, lanes):
        good = make_flit(bench.rng, flit_type, seq, LC_ACK, bench.rng.randrange(SEQ_SPACE))
        errors = [(100, 0x5A)] if kind in ("unc", "crc") else []
        corrections = [(6, 0x21)] if kind == "fixed" else []
        return Received(good, corrections, errors, kind == "unc", lanes)

    bench.send(slot(TYPE_PAYLOAD, 0, "clean", [0, 0, 0, 0]))
    # Burst on lane 2: two bytes corrected there, the third codeword uncorrectable
    bench.send(slot(TYPE_PAYLOAD, 1, "unc", [0, 0, 2, 0]))
    # Double error miscorrected onto lane 2, caught by the CRC
    bench.send(slot(TYPE_PAYLOAD, 1, "crc", [0, 0, 1, 0]))
    # Nothing located: no lane
    bench.send(slot(TYPE_PAYLOAD, 1, "unc", [0, 0, 0, 0]))
    bench.send(slot(TYPE_PAYLOAD, 1, "crc", [0, 0, 0, 0]))
    # Flits that pass the CRC, a reserved type included, credit their lanes and charge none
    bench.send(slot(TYPE_PAYLOAD, 1, "fixed", [1, 0, 1, 0]))
    bench.send(slot(TYPE_RESERVED, 0, "clean", [3, 0, 0, 0]))
    bench.send(slot(TYPE_IDLE, 2, "crc", [0, 3, 0, 1]))
    await bench.drain()

    # In check, control flits count as well
    bench.state = STATE_CHECK
    bench.send(slot(TYPE_CONTROL, 0, "unc", [0, 0, 0, 3]))
    await bench.drain()

    # Without reception a slot gets no verdict
    bench.rx_enable = 0
    bench.send(slot(TYPE_CONTROL, 0, "unc", [1, 1, 1, 1]))
    await bench.drain()

    charged = [sum(r["lane_uncorrectable"][lane] for r in bench.reports) for lane in range(4)]
    assert charged == [0, 1, 2, 2], charged
    rejected = sum(r["uncorrectable"] + r["crc_error"] for r in bench.reports)
    assert rejected == 6, rejected
    corrected = [sum(r["lane_corrected"][lane] for r in bench.reports) for lane in range(4)]
    assert corrected == [4, 0, 1, 0], corrected


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def retrain_and_session_end(dut):
    """A retrain drops held flits beyond the gap after the flit being written; session end."""
    bench = await started(dut, SEED + 7)
    bench.take_rate = 0.5
    for seq in (0, 1, 3, 4, 5):
        bench.send(flit(bench, TYPE_PAYLOAD, seq))
    await bench.run(RESULT_LATENCY + 8 * 5 - 3)
    bench.retrain_cycles.add(bench.cycle + 1)
    bench.state = STATE_RETRAIN
    await bench.run(1)
    bench.rx_enable = 0
    await bench.drain()
    await bench.run(20)
    assert len(bench.drops) == 1 and bench.drops[0] > bench.retrains[0]
    assert bench.model.H == bench.model.E == 2
    bench.rx_enable = 1
    bench.state = STATE_UP
    for seq in (2, 3, 4):
        bench.send(flit(bench, TYPE_PAYLOAD, seq))
    await bench.drain()
    await bench.run(60)
    assert bench.model.E == 5
    bench.rx_enable = 0
    bench.state = STATE_RETRAIN
    await bench.run(40)
    bench.session_end_cycles.add(bench.cycle + 1)
    await bench.run(4)
    assert bench.model.E == 0 and bench.release == 0
    bench.rx_enable = 1
    bench.state = STATE_UP
    bench.send(flit(bench, TYPE_PAYLOAD, 0))
    await bench.drain()
    assert bench.model.E == 1


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def random_closed_loop(dut):
    """Random errors at x4, x2 and x1 with a far transmitter answering our link control."""
    for width, error_rate, slots in ((4, 0.12, 500), (2, 0.2, 150), (1, 0.2, 60)):
        bench = await started(dut, SEED + 8 + width, width=width, clock=width == 4)
        bench.take_rate = 0.9
        bench.release_stall = 0.3
        await bench.closed_loop(slots, error_rate)
        await bench.closed_loop(400 // width, 0.0, traffic=0.0)
        await bench.drain()
        await bench.run(LOOP_DELAY + 50)
        accepted = sum(r["received"] for r in bench.reports)
        assert accepted == len(bench.writes)
        kinds = [kind for _, (kind, _) in bench.taken_log]
        stats = {
            name: sum(r[name] for r in bench.reports)
            for name in ("received", "bad_flit", "duplicate", "hold_overflow", "good_traffic")
        }
        stats["naks"] = kinds.count(LC_NAK)
        stats["gobacks"] = kinds.count(LC_GOBACK)
        dut._log.info("x%d: %s", width, stats)
        assert stats["naks"] > 5 and stats["duplicate"] > 0
        assert bench.model.E == bench.far.N, (bench.model.E, bench.far.N)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def reset_under_traffic(dut):
    """Reset in the middle of raw beats, verdicts and hold writes; traffic again after it."""
    for reset_at in (6, 13, 17, 25):
        bench = await started(dut, SEED + 20 + reset_at, clock=reset_at == 6)
        bench.take_rate = 0.5
        for seq in range(6):
            bench.send(flit(bench, TYPE_PAYLOAD, seq, bench.rng.choice(["clean", "fixed"])))
        await bench.run(reset_at)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        bench.idle_inputs()
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        bench = Bench(dut, SEED + 40 + reset_at)
        bench.take_rate = 0.5
        bench.next_raw = 1
        for seq in range(5):
            bench.send(flit(bench, TYPE_PAYLOAD, seq))
        await bench.drain()
        assert bench.writes == list(range(5))


def test_rx_checker():
    run(
        name="rxcheck",
        toplevel="um_rx_checker_tb",
        rtl=[
            "um_pkg.sv",
            "if/um_fec_rx_if.sv",
            "if/um_hold_if.sv",
            "if/um_rx_lc_if.sv",
            "if/um_tx_lc_if.sv",
            "if/um_rx_status_if.sv",
            "if/um_link_status_if.sv",
            "lib/um_vote_reg.sv",
            "rx_checker/um_rx_crc_table_pkg.sv",
            "rx_checker/um_rx_check_pkg.sv",
            "rx_checker/um_rx_crc.sv",
            "rx_checker/um_crc_fixup.sv",
            "rx_checker/um_nak_tracker.sv",
            "rx_checker/um_lc_select.sv",
            "rx_checker/um_rx_verdict.sv",
            "rx_checker/um_rx_state_check.sv",
            "rx_checker/um_rx_checker.sv",
        ],
        sources=[
            "dv/tests/unit/rx_checker/um_rx_checker_tb.sv",
            "dv/checkers/um_reset_seen.sv",
            "dv/checkers/um_rx_checker_checker.sv",
        ],
        seed=SEED,
    )


if __name__ == "__main__":
    pytest.main([__file__])
