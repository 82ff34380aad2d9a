"""Egress crossing model on its own, with the port played by hand."""

import importlib.util
import random
import sys
from pathlib import Path

import pytest

MODEL_DIR = Path(__file__).resolve().parents[3] / "model"
if "model" not in sys.modules:
    spec = importlib.util.spec_from_file_location(
        "model", MODEL_DIR / "__init__.py", submodule_search_locations=[str(MODEL_DIR)])
    module = importlib.util.module_from_spec(spec)
    sys.modules["model"] = module
    spec.loader.exec_module(module)

from model.port_egress import (  # noqa: E402
    CLOSING,
    COLUMNS,
    DATA_CHECK_LSB,
    DATA_LSB,
    GROUP_BITS,
    KEEP_ALL,
    META_LSB,
    EgressError,
    EgressModel,
    Row,
    decode_row,
    encode_row,
    group_check,
    keep_of,
    message_rows,
)

CORE_PS = 12500
PORT_PS = 10000


class Bench:
    """Both clocks stepped in time order. The test plays the port: it names what each port
    edge samples, and core edges in between carry the core state set last."""

    def __init__(self, port_ps=PORT_PS):
        self.model = EgressModel(CORE_PS, port_ps)
        self.port_ps = port_ps
        self.next_core = CORE_PS
        self.next_port = port_ps + 3100
        self.rst_n = 0
        self.run = 0
        self.stopped = 0
        self.port_rst_n = 0
        self.rng = random.Random(7)

    def _core_until(self, time):
        while self.next_core < time:
            self.core()

    def _port_until(self, time):
        # Port edges that the test did not play keep an offer that was not taken
        while self.next_port < time:
            self.port(self.model.offered, 0)

    def core(self, writes=(), drop=0):
        self._port_until(self.next_core)
        self.model.core_edge(self.next_core, self.rst_n, [encode_row(row) for row in writes],
                             drop=drop, stopped=self.stopped, run=self.run)
        self.next_core += CORE_PS

    def core_coded(self, coded):
        self._port_until(self.next_core)
        self.model.core_edge(self.next_core, self.rst_n, coded, stopped=self.stopped,
                             run=self.run)
        self.next_core += CORE_PS

    def port(self, offer=None, ready=0, rst_n=None):
        self._core_until(self.next_port)
        rst_n = self.port_rst_n if rst_n is None else rst_n
        self.model.port_edge(self.next_port, rst_n, int(offer is not None), ready, offer)
        self.next_port += self.port_ps

    def idle_port(self, count):
        for _ in range(count):
            self.port()

    def power_on(self):
        # Core reset of three cycles with the port held, then the flush ends
        for _ in range(3):
            self.core()
        self.idle_port(6)
        self.rst_n = 1
        self.port_rst_n = 1
        self.idle_port(4)
        self.run = 1
        self.core()
        self.idle_port(6)

    def take(self, rows, ready=1):
        for row in rows:
            self.port(row.beat, ready)

    def core_reset(self, cycles=1):
        self.rst_n = 0
        for _ in range(cycles):
            self.core()
            self.run = 0
            self.stopped = 0
        self.rst_n = 1


def test_code_follows_the_column_rule():
    assert group_check(1) == 0x07
    assert group_check(1 << 56) == 0x1F
    assert len(set(COLUMNS)) == 64
    for bit in range(8):
        assert sum((column >> bit) & 1 for column in COLUMNS) == 26


def test_single_errors_corrected_double_and_poison_not():
    rng = random.Random(1)
    row = Row(rng.getrandbits(256), 5, 1)
    coded = encode_row(row)
    assert decode_row(coded) == row
    for bit in range(296):
        assert decode_row(coded ^ (1 << bit)) == row, bit
    for group in range(4):
        first = DATA_LSB + group * GROUP_BITS + rng.randrange(32)
        second = first + 1 + rng.randrange(31)
        assert decode_row(coded ^ (1 << first) ^ (1 << second)) is None
        assert decode_row(coded ^ (1 << first) ^ (1 << (DATA_CHECK_LSB + 8 * group))) is None
    assert decode_row(coded ^ (0b11 << META_LSB)) is None
    poisoned = encode_row(row, poison=True)
    assert decode_row(poisoned) is None
    for bit in range(296):
        assert decode_row(poisoned ^ (1 << bit)) is None, bit


def test_keep_from_dword_count():
    assert keep_of(0) == KEEP_ALL
    assert keep_of(1) == 0xF
    assert keep_of(7) == 0x0FFFFFFF
    rows = message_rows(random.Random(2), 21)
    assert [(row.dwords, row.last) for row in rows] == [(0, 0), (0, 0), (5, 1)]


def test_rows_in_order():
    bench = Bench()
    bench.power_on()
    rows = message_rows(bench.rng, 20) + message_rows(bench.rng, 8)
    bench.core(rows[:2])
    bench.core(rows[2:4])
    bench.idle_port(3)
    bench.take(rows)
    bench.model.finish()
    assert bench.model.counts.messages == 2


def test_corrected_row_offered_corrected():
    bench = Bench()
    bench.power_on()
    row = message_rows(bench.rng, 8)[0]
    bench.core_coded([encode_row(row) ^ (1 << (DATA_LSB + 77))])
    bench.take([row])
    bench.model.finish()
    assert bench.model.counts.corrected_rows == 1


def test_wrong_order_rejected():
    bench = Bench()
    bench.power_on()
    rows = message_rows(bench.rng, 24)
    bench.core(rows[:2])
    bench.core(rows[2:])
    with pytest.raises(EgressError, match="expected"):
        bench.take([rows[1]])


def test_offer_in_port_reset_rejected():
    bench = Bench()
    bench.power_on()
    rows = message_rows(bench.rng, 24)
    bench.core(rows)
    with pytest.raises(EgressError, match="during the port reset"):
        bench.port(rows[0].beat, 0, rst_n=0)


def test_offer_withdrawn_rejected():
    bench = Bench()
    bench.power_on()
    rows = message_rows(bench.rng, 24)
    bench.core(rows)
    bench.port(rows[0].beat, 0)
    with pytest.raises(EgressError, match="changed"):
        bench.port(None)


def test_port_reset_drops_the_cut_message_and_counts_it():
    bench = Bench()
    bench.power_on()
    cut = message_rows(bench.rng, 64)
    after = message_rows(bench.rng, 16)
    bench.core(cut[:2])
    bench.core(cut[2:4])
    bench.take(cut[:3])
    bench.port(rst_n=0)
    bench.core(cut[4:6])
    bench.core(cut[6:])
    bench.core(after, drop=1)
    bench.take(after)
    bench.model.finish()
    assert bench.model.counts.drops == 1
    assert bench.model.counts.dropped_rows == 5


def test_uncounted_drop_rejected():
    bench = Bench()
    bench.power_on()
    cut = message_rows(bench.rng, 24)
    bench.core(cut)
    bench.take(cut[:1])
    bench.port(rst_n=0)
    with pytest.raises(EgressError, match="did not pulse"):
        for _ in range(20):
            bench.core()


def test_spurious_drop_rejected():
    bench = Bench()
    bench.power_on()
    with pytest.raises(EgressError, match="no message dropped"):
        bench.core(drop=1)


def test_port_reset_after_tlast_drops_nothing():
    bench = Bench()
    bench.power_on()
    first = message_rows(bench.rng, 16)
    second = message_rows(bench.rng, 16)
    bench.core(first)
    bench.core(second)
    bench.take(first)
    bench.port(rst_n=0)
    bench.take(second)
    bench.model.finish()
    assert bench.model.counts.drops == 0


def test_core_reset_held_beat_then_closing():
    bench = Bench()
    bench.power_on()
    cut = message_rows(bench.rng, 32)
    bench.core(cut[:2])
    bench.core(cut[2:])
    bench.take(cut[:1])
    bench.port(cut[1].beat, 0)
    bench.core_reset()
    for _ in range(8):
        bench.port(cut[1].beat, 0)
    bench.port(cut[1].beat, 1)
    bench.port(CLOSING, 1)
    bench.run = 1
    fresh = message_rows(bench.rng, 16)
    bench.core(fresh)
    bench.idle_port(2)
    bench.take(fresh)
    bench.model.finish()
    assert bench.model.counts.closing == 1
    assert bench.model.counts.flushed_rows == 2


def test_new_beat_after_fourth_edge_rejected():
    bench = Bench()
    bench.power_on()
    cut = message_rows(bench.rng, 32)
    bench.core(cut[:2])
    bench.core(cut[2:])
    bench.core_reset()
    bench.take(cut[:4])
    with pytest.raises(EgressError, match="nothing to offer"):
        bench.port(CLOSING, 1)


def test_missing_closing_beat_rejected():
    bench = Bench()
    bench.power_on()
    cut = message_rows(bench.rng, 32)
    bench.core(cut)
    bench.take(cut[:2])
    bench.core_reset()
    bench.idle_port(8)
    bench.run = 1
    bench.core()
    bench.idle_port(8)
    with pytest.raises(EgressError, match="closing"):
        bench.model.finish()


def test_port_reset_in_flush_clears_held_beat():
    bench = Bench()
    bench.power_on()
    rows = message_rows(bench.rng, 16)
    bench.core(rows)
    bench.take(rows[:1])
    bench.port(rows[1].beat, 0)
    bench.core_reset()
    for _ in range(6):
        bench.port(rows[1].beat, 0)
    bench.port(rst_n=0)
    bench.port(rst_n=0)
    bench.idle_port(4)
    bench.run = 1
    bench.core()
    bench.idle_port(8)
    bench.model.finish()
    with pytest.raises(EgressError):
        bench.port(rows[1].beat, 1)


def test_stop_reported_and_closed_by_core_reset():
    bench = Bench()
    bench.power_on()
    rows = message_rows(bench.rng, 24)
    bad = encode_row(rows[1]) ^ (0b101 << (DATA_LSB + 64))
    bench.core_coded([encode_row(rows[0]), bad])
    bench.core([rows[2]])
    bench.take(rows[:1])
    bench.idle_port(4)
    with pytest.raises(EgressError, match="in place of a row"):
        bench.model.port_edge(bench.next_port, 1, 1, 0, rows[1].beat)
    bench.next_port += PORT_PS
    for _ in range(4):
        bench.core()
    bench.stopped = 1
    for _ in range(20):
        bench.core()
    bench.core_reset()
    bench.idle_port(6)
    bench.port(CLOSING, 1)
    bench.run = 1
    bench.core()
    bench.idle_port(8)
    bench.model.finish()
    assert bench.model.counts.stops == 1


def test_stop_not_reported_rejected():
    bench = Bench()
    bench.power_on()
    row = message_rows(bench.rng, 8)[0]
    bench.core_coded([encode_row(row, poison=True)])
    with pytest.raises(EgressError, match="core_stopped is still low"):
        for _ in range(30):
            bench.core()


def test_drop_pulse_in_flush_rejected():
    bench = Bench()
    bench.power_on()
    bench.core_reset()
    with pytest.raises(EgressError, match="flush is pending"):
        bench.core(drop=1)


def test_stop_allowed_while_the_beat_ahead_is_offered():
    bench = Bench()
    bench.power_on()
    rows = message_rows(bench.rng, 24)
    bench.core_coded([encode_row(rows[0]), encode_row(rows[1], poison=True)])
    bench.port(rows[0].beat, 0)
    bench.stopped = 1
    for _ in range(10):
        bench.core()
    bench.port(rows[0].beat, 1)
    for _ in range(10):
        bench.core()


def test_port_reset_after_flush_clears_held_first_beat():
    bench = Bench()
    bench.power_on()
    rows = message_rows(bench.rng, 16)
    bench.core(rows)
    bench.idle_port(3)
    bench.port(rows[0].beat, 0)
    bench.core_reset()
    for _ in range(8):
        bench.port(rows[0].beat, 0)
    bench.run = 1
    bench.core()
    for _ in range(8):
        bench.port(rows[0].beat, 0)
    bench.port(rst_n=0)
    with pytest.raises(EgressError, match="nothing to offer"):
        bench.port(rows[0].beat, 1)
