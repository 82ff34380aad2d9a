"""Ingress crossing model on its own, against a behavioural crossing and planted faults."""

import random
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from ingress_bench import (  # noqa: E402
    BehaviouralCrossing,
    Faults,
    index_of,
    message_of,
    power_on,
)
from model.port_ingress import ABORT_BEAT, FIFO_DEPTH, Beat, CrossingError, IngressModel  # noqa: E402

SEED = 4410
CORE_PS = 12500


def started(port_mhz, seed=SEED, **options):
    """A bench after power-on with a confirmed session, a sink always ready and an idle source."""
    bench = BehaviouralCrossing(seed, port_mhz, **options)
    bench.source.stopped = True
    bench.source.idle = 0.0
    bench.sink_ready = 1.0
    power_on(bench)
    bench.session = True
    bench.run(3000)
    assert not bench.model.flush_pending()
    return bench


def run_script(bench, script, nanoseconds=4000):
    bench.script = script
    bench.run(nanoseconds)
    assert bench.script is None, "script did not finish"


def messages(beats):
    """Delivered beats as (message, index) pairs, the abort beat as ('abort', 0)."""
    return [("abort", 0) if beat == ABORT_BEAT else (message_of(beat), index_of(beat)) for beat in beats]


def whole(message, length):
    return [(message, index) for index in range(length)]


# Directed cases


@pytest.mark.parametrize("cut_beat", [2, 3])
def test_port_reset_cuts_message_into_abort_beat(cut_beat):
    bench = started(40)
    source = bench.source
    first = source.queue_message(4)

    def script():
        while len(source.taken_of(first)) < cut_beat:
            yield
        bench.port_reset_low = True
        yield
        yield
        bench.port_reset_low = False
        source.queue_message(3)

    run_script(bench, script())
    bench.quiesce()
    assert messages(bench.delivered) == whole(first, cut_beat) + [("abort", 0)] + whole(first + 1, 3)
    assert bench.model.stats.aborts == 1
    assert not bench.model.pending_beats()


def test_port_reset_after_last_beat_delivers_message():
    bench = started(40)
    source = bench.source
    first = source.queue_message(4)

    def script():
        while len(source.taken_of(first)) < 4:
            yield
        bench.port_reset_low = True
        yield
        bench.port_reset_low = False
        source.queue_message(2)

    run_script(bench, script())
    bench.quiesce()
    assert messages(bench.delivered) == whole(first, 4) + whole(first + 1, 2)
    assert bench.model.stats.aborts == 0
    assert bench.model.stats.markers_dropped == 0
    assert bench.model.stats.ordinary_checks == 1


def test_port_reset_with_full_fifo_waits_for_room():
    bench = started(80)
    source = bench.source
    first = source.queue_message(12)
    bench.sink_ready = 0.0

    def script():
        for _ in range(40):
            yield
        assert len(source.taken_of(first)) == FIFO_DEPTH, "the port takes exactly as many beats as it holds"
        bench.port_reset_low = True
        yield
        bench.port_reset_low = False
        source.queue_message(2)
        for _ in range(20):
            yield
        assert len(source.taken_beats) == FIFO_DEPTH, "a beat taken while the marker waits for room"
        bench.sink_ready = 1.0

    run_script(bench, script())
    bench.quiesce()
    assert messages(bench.delivered) == whole(first, FIFO_DEPTH) + [("abort", 0)] + whole(first + 1, 2)


def test_port_reset_twice_while_marker_waits():
    bench = started(80)
    source = bench.source
    first = source.queue_message(12)
    bench.sink_ready = 0.0

    def script():
        for _ in range(40):
            yield
        bench.port_reset_low = True
        yield
        bench.port_reset_low = False
        for _ in range(3):
            yield
        bench.port_reset_low = True
        yield
        yield
        bench.port_reset_low = False
        source.queue_message(2)
        for _ in range(20):
            yield
        assert len(source.taken_beats) == FIFO_DEPTH
        bench.sink_ready = 1.0

    run_script(bench, script())
    bench.quiesce()
    assert messages(bench.delivered) == whole(first, FIFO_DEPTH) + [("abort", 0)] + whole(first + 1, 2)


@pytest.mark.parametrize("reset_cycles", [1, 3])
def test_core_reset_mid_message_drains_source(reset_cycles):
    bench = started(40)
    source = bench.source
    first = source.queue_message(16)

    def script():
        while len(source.taken_of(first)) < 5:
            yield
        bench.core_reset_pulse = reset_cycles
        bench.session = False
        yield
        while bench.model.flush_pending():
            yield
        source.queue_message(3)
        # The drain does not wait for the session
        while len(source.taken_of(first)) < 16:
            yield
        bench.session = True

    run_script(bench, script(), 20000)
    bench.quiesce()
    delivered = messages(bench.delivered)
    assert delivered[-3:] == whole(first + 1, 3)
    assert all(pair[0] == first for pair in delivered[:-3])
    stats = bench.model.stats
    assert stats.lost_at_port <= 4
    assert stats.drained == 16 - len(delivered[:-3]) - stats.lost_in_flush - stats.lost_at_port


def test_one_cycle_core_reset_at_40mhz():
    bench = started(40)
    flushes = bench.model.stats.flushes
    bench.core_reset_pulse = 1
    bench.run(4000)
    assert bench.model.stats.flushes == flushes + 1
    assert not bench.model.flush_pending()


def test_session_end_keeps_waiting_messages():
    bench = started(80)
    source = bench.source
    bench.sink_ready = 0.0
    for _ in range(3):
        source.queue_message(2)
    bench.run(1000)
    bench.session = False
    bench.sink_ready = 1.0
    bench.run(2000)
    assert messages(bench.delivered) == whole(1, 2) + whole(2, 2) + whole(3, 2)


def test_marker_passes_while_session_is_down():
    bench = started(80)
    source = bench.source
    first = source.queue_message(12)

    def script():
        while len(source.taken_of(first)) < 3:
            yield
        bench.session = False
        for _ in range(10):
            yield
        bench.port_reset_low = True
        yield
        bench.port_reset_low = False

    run_script(bench, script())
    taken = len(source.taken_of(first))
    assert taken < 12
    assert messages(bench.delivered) == whole(first, taken) + [("abort", 0)]


def test_port_reset_after_bad_keep_still_aborts():
    bench = started(80)
    source = bench.source
    first = source.queue_message(5)
    bad = source.beats[1]
    source.beats[1] = Beat(bad.data, 0x0000FFFF, False)

    def script():
        while len(source.taken_of(first)) < 3:
            yield
        bench.port_reset_low = True
        yield
        bench.port_reset_low = False

    run_script(bench, script())
    delivered = bench.delivered
    assert delivered[1].keep == 0x0000FFFF
    assert messages(delivered) == whole(first, 3) + [("abort", 0)]


def test_port_reset_after_flush_ends_drain(faults=None):
    bench = started(40, faults=faults)
    source = bench.source
    first = source.queue_message(12)

    def script():
        while len(source.taken_of(first)) < 3:
            yield
        bench.core_reset_pulse = 1
        bench.session = False
        yield
        while bench.model.flush_pending():
            yield
        while not bench.model.draining:
            yield
        while len(source.taken_of(first)) < 9:
            yield
        bench.port_reset_low = True
        yield
        bench.port_reset_low = False
        source.queue_message(4)
        for _ in range(12):
            yield
        bench.session = True

    run_script(bench, script(), 20000)
    bench.quiesce()
    assert messages(bench.delivered)[-4:] == whole(first + 1, 4)
    assert bench.model.stats.aborts == 0


def test_port_reset_during_flush_cancels_drain(faults=None):
    bench = started(40, faults=faults)
    source = bench.source
    first = source.queue_message(8)

    def script():
        while len(source.taken_of(first)) < 3:
            yield
        bench.core_reset_pulse = 1
        bench.session = False
        yield
        for _ in range(2):
            yield
        bench.port_reset_low = True
        for _ in range(4):
            yield
        bench.port_reset_low = False
        source.queue_message(4)
        while bench.model.flush_pending():
            yield
        assert not bench.model.draining
        for _ in range(8):
            yield
        bench.session = True

    run_script(bench, script(), 20000)
    bench.quiesce()
    assert messages(bench.delivered)[-4:] == whole(first + 1, 4)
    assert bench.model.stats.drained == 0


# Random runs


def random_run(seed, port_mhz, jitter, faults=None, segments=60):
    rng = random.Random(seed)
    bench = BehaviouralCrossing(seed, port_mhz, jitter=jitter, faults=faults)
    power_on(bench)
    bench.session = True
    bench.run(2000)
    for _ in range(segments):
        choice = rng.random()
        if choice < 0.12:
            bench.port_reset_low = True
            bench.run_port_edges(rng.randint(1, 6))
            bench.port_reset_low = False
        elif choice < 0.2:
            bench.core_reset_pulse = rng.choice([1, 1, 3, 5])
            bench.session = rng.random() < 0.3
        elif choice < 0.3:
            bench.session = not bench.session
        elif choice < 0.4:
            bench.sink_ready = rng.choice([0.0, 0.1, 1.0])
        else:
            bench.sink_ready = rng.uniform(0.2, 1.0)
        bench.run(rng.uniform(50, 600))
    bench.quiesce(5000)
    leftover = bench.model.pending_beats()
    assert not leftover, f"{len(leftover)} beats taken and never handed over"
    return bench


@pytest.mark.parametrize("seed", range(8))
def test_random_ratios_with_jitter(seed):
    port_mhz = random.Random(SEED + seed).uniform(40, 160)
    bench = random_run(SEED + seed, port_mhz, jitter=0.02)
    stats = bench.model.stats
    assert stats.delivered > 100
    assert stats.flushes > 1 and stats.port_resets > 1


@pytest.mark.parametrize("port_mhz", [40, 60, 80, 80.008, 100, 160])
def test_ratios(port_mhz):
    bench = random_run(SEED + 100, port_mhz, jitter=0.0)
    assert bench.model.stats.delivered > 100


FAULTS = [
    "no_abort",
    "flush_keeps",
    "late_close",
    "ready_in_reset",
    "no_drain",
    "drain_survives_reset",
    "extra_entry",
    "ignores_session",
    "skips_beat",
    "marker_not_waiting",
]


@pytest.mark.parametrize("fault", FAULTS)
def test_planted_fault_is_caught(fault):
    runs = [lambda faults, seed=seed: random_run(SEED + 200 + seed, [40, 80, 160][seed % 3], 0.02,
                                                 faults)
            for seed in range(6)]
    runs += [test_port_reset_after_flush_ends_drain, test_port_reset_during_flush_cancels_drain]
    caught = 0
    for run in runs:
        try:
            run(Faults(**{fault: True}))
        except (CrossingError, AssertionError):
            caught += 1
    assert caught, f"{fault} passed in every run"


# Single rules, event by event


def model_after_power_on():
    model = IngressModel()
    time = 0
    for _ in range(4):
        model.core_edge(time, True, False, True)
        time += CORE_PS
    model.core_edge(time, False, True, True)
    model.core_edge(time + CORE_PS, False, True, False)
    # Idle port cycles while the grant crosses
    for edge in range(1, 4):
        model.port_edge(time + CORE_PS + edge * 6250, False, False)
    return model, time + CORE_PS


def test_rule_ready_in_port_reset():
    model = IngressModel()
    with pytest.raises(CrossingError, match="tready high in a cycle of the port reset"):
        model.port_edge(1000, True, True)


def test_rule_nothing_before_first_flush():
    model = IngressModel()
    model.core_edge(0, False, True, False)
    with pytest.raises(CrossingError, match="no flush done since power-on"):
        model.port_edge(1000, False, True, True, Beat(1, 0xFFFFFFFF, True))


def test_rule_closing_edge():
    model, time = model_after_power_on()
    period = 6250
    reset_edge = time + 2 * CORE_PS
    model.core_edge(reset_edge, True, True, False)
    port = reset_edge
    for edge in range(1, 5):
        port += period
        model.port_edge(port, False, True, True, Beat(edge, 0xFFFFFFFF, False))
    assert model.stats.lost_at_port == 4
    with pytest.raises(CrossingError, match="port edge 5 after the reset edge"):
        model.port_edge(port + period, False, True)


def test_rule_flush_bit_after_reset_edge():
    model, time = model_after_power_on()
    model.core_edge(time + CORE_PS, True, True, False)
    with pytest.raises(CrossingError, match="flush bit low in the cycle after a reset edge"):
        model.core_edge(time + 2 * CORE_PS, False, True, False)


def test_rule_wrong_beat():
    model, time = model_after_power_on()
    port = time + 100 * CORE_PS
    model.port_edge(port, False, True, True, Beat(5, 0xFFFFFFFF, True))
    with pytest.raises(CrossingError, match="expected"):
        model.core_edge(port + CORE_PS, False, True, False, Beat(6, 0xFFFFFFFF, True))


def test_rule_grant_crossing():
    model, time = model_after_power_on()
    model.core_edge(time + CORE_PS, True, True, False)
    model.core_edge(time + 2 * CORE_PS, False, True, True)
    model.core_edge(time + 3 * CORE_PS, False, True, False)
    model.core_edge(time + 4 * CORE_PS, False, True, False)
    with pytest.raises(CrossingError, match="port edge 2 after the flush bit fell"):
        model.port_edge(time + 3 * CORE_PS + 1, False, False)
        model.port_edge(time + 4 * CORE_PS + 1, False, True)


def test_rule_first_cycle_after_port_reset():
    model, time = model_after_power_on()
    port = time + 100 * CORE_PS
    model.port_edge(port - 6250, False, False)
    model.port_edge(port, True, False)
    with pytest.raises(CrossingError, match="first cycle after the port reset not ordinary"):
        model.port_edge(port + 6250, False, False, True, Beat(1, 0xFFFFFFFF, True))
