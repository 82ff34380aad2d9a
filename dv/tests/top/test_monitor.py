"""Deframing and replay classification of the lane monitor, driven by hand."""

import logging
import random

import modelpath  # noqa: F401
import pytest
from channel import REACTION, Direction, LaneMonitor
from model import flit, framing, lanes
from model.flit import KIND_ACK, KIND_GOBACK, KIND_NAK, TYPE_CONTROL, TYPE_IDLE, TYPE_PAYLOAD, LinkControl

STATE_LOCK = 1
STATE_EXCHANGE = 2
STATE_CHECK = 3
STATE_UP = 4
STATE_RETRAIN = 5
ALL_LANES = (0, 1, 2, 3)


class FirstWordCutUnreported(AssertionError):
    """A slot whose lanes were partly switched off in its first cycle went unreported."""


class LaneStream:
    """A transmitter's lane words, cycle by cycle: blocks every 1,025th word on the lanes that are on,
    flits striped over the lanes the slot started on, and scrambled filler on every other lane."""

    def __init__(self):
        self.position = lanes.WORDS_PER_PERIOD
        self.on = ALL_LANES
        self.state = STATE_LOCK
        self.queue = []
        self.slot = None  # (striped words, lanes, next word)

    def send(self, clean, slot_lanes):
        self.queue.append((clean, tuple(slot_lanes)))

    def step(self):
        """Words and idle mask of one cycle. A slot starts on the lanes that were on in the cycle before."""
        words = [0, 0, 0, 0]
        idle = sum(1 << lane for lane in ALL_LANES if lane not in self.on)
        if self.position == lanes.WORDS_PER_PERIOD:
            self.position = 0
            for lane in self.on:
                words[lane] = lanes.AlignBlock(lane=lane, state=self.state, session=1).encode()
            return tuple(words), idle
        if self.slot is None and self.queue:
            clean, slot_lanes = self.queue[0]
            if self.position % (32 // len(slot_lanes)) == 0:
                self.queue.pop(0)
                self.slot = [lanes.stripe(clean, len(slot_lanes)), slot_lanes, 0]
        for lane in self.on:
            word = 0
            if self.slot is not None and lane in self.slot[1]:
                word = self.slot[0][self.slot[1].index(lane)][self.slot[2]]
            words[lane] = word ^ lanes.keystream_words(lane)[self.position]
        if self.slot is not None:
            self.slot[2] += 1
            if self.slot[2] == len(self.slot[0][0]):
                self.slot = None
        self.position += 1
        return tuple(words), idle

    def run(self, cycles, sink):
        for _ in range(cycles):
            sink(*self.step())

    def to_slot_start(self, width, sink):
        """Runs to the cycle before a slot start at `width`, past the block if one is near."""
        while self.position == lanes.WORDS_PER_PERIOD or (self.position + 1) % (32 // width) or \
                self.position + 1 >= lanes.WORDS_PER_PERIOD - 64:
            sink(*self.step())


def locked_stream(sink, on):
    """Two block periods on every lane, so that each locks, then `on` alone, up, at the next block."""
    stream = LaneStream()
    stream.run(2 * lanes.BLOCK_PERIOD + 1, sink)
    stream.on = tuple(on)
    stream.state = STATE_UP
    while stream.position != lanes.WORDS_PER_PERIOD:
        sink(*stream.step())
    return stream


def control_flit():
    return flit.build_flit(0, TYPE_CONTROL, LinkControl())


def deframer_events():
    deframer = lanes.Deframer()
    events = []
    return deframer, events, lambda words, idle: events.extend(deframer.push(words, idle))


def kinds(events):
    return [event[0] for event in events if event[0] in ("flit", "cut")]


def test_flit_goes_on_across_a_retrain_at_x1_and_x2():
    # the retrain switches on every allowed lane within the flit, which goes on whole on its own lanes
    for slot_lanes in ((1,), (2, 3)):
        deframer, events, sink = deframer_events()
        stream = locked_stream(sink, slot_lanes)
        sent = flit.build_flit(17, TYPE_PAYLOAD, LinkControl(KIND_ACK, 16), list(range(59)), 0)
        stream.to_slot_start(len(slot_lanes), sink)
        events.clear()
        stream.send(sent, slot_lanes)
        stream.run(5, sink)
        stream.on = ALL_LANES
        stream.state = STATE_RETRAIN
        stream.run(40, sink)
        assert kinds(events) == ["flit"]
        assert events[-1][1] == sent and events[-1][3] == slot_lanes


def test_flit_cut_by_lanes_switched_off():
    # disabled: every lane idle within the flit
    deframer, events, sink = deframer_events()
    stream = locked_stream(sink, (0, 1))
    stream.to_slot_start(2, sink)
    events.clear()
    stream.send(flit.build_flit(40, TYPE_PAYLOAD, LinkControl(KIND_ACK, 39), list(range(59)), 0), (0, 1))
    stream.run(6, sink)
    stream.on = ()
    stream.run(20, sink)
    assert kinds(events) == ["cut"]
    _, slot_lanes, words, words_per_flit, stopped, header, since = events[-1]
    assert (slot_lanes, words, words_per_flit, stopped, since) == ((0, 1), 5, 16, (0, 1), 5)
    assert header == flit.flit_header(40, TYPE_PAYLOAD, 0)

    # a retrain whose allowed lanes leave out lane 0 of the slot
    deframer, events, sink = deframer_events()
    stream = locked_stream(sink, (0, 1))
    stream.to_slot_start(2, sink)
    events.clear()
    stream.send(control_flit(), (0, 1))
    stream.run(3, sink)
    stream.on = (1, 2, 3)
    stream.run(20, sink)
    assert kinds(events) == ["cut"] and events[-1][4] == (0,)


def test_filler_cut_short_is_not_reported():
    deframer, events, sink = deframer_events()
    stream = locked_stream(sink, (0, 1, 2, 3))
    stream.to_slot_start(4, sink)
    stream.run(3, sink)
    stream.on = ()
    stream.run(10, sink)
    assert not kinds(events)


def monitor_on_lanes():
    monitor = LaneMonitor("A->B", Direction("A->B", random.Random(1)), logging.getLogger("test_monitor"))
    return monitor, lambda words, idle: monitor.observe(words, idle, monitor.cycle + 1)


def test_monitor_counts_a_cut_flit_at_a_retrain():
    monitor, sink = monitor_on_lanes()
    stream = locked_stream(sink, (0,))
    stream.to_slot_start(1, sink)
    stream.send(control_flit(), (0,))
    stream.send(control_flit(), (0,))
    stream.run(40, sink)
    assert monitor.counts["control"] == 1
    # lane 0 is outside the allowed lanes, and lanes 1 and 2 show the retrain before they lock
    stream.on = (1, 2)
    stream.state = STATE_RETRAIN
    stream.run(lanes.BLOCK_PERIOD, sink)
    monitor.finish_cuts()
    assert monitor.counts["cut_short"] == 1
    assert not monitor.errors


def test_monitor_takes_a_cut_in_check_followed_by_exchange():
    # a side whose lanes are still good goes from lock to exchange in the next cycle
    monitor, sink = monitor_on_lanes()
    stream = locked_stream(sink, (0,))
    stream.state = STATE_CHECK
    stream.to_slot_start(1, sink)
    stream.send(control_flit(), (0,))
    stream.run(30, sink)
    stream.on = (1, 2)
    stream.state = STATE_EXCHANGE
    stream.run(lanes.BLOCK_PERIOD, sink)
    monitor.finish_cuts()
    assert monitor.counts["cut_short"] == 1
    assert not monitor.errors


def test_monitor_fails_a_cut_while_the_link_stays_up():
    monitor, sink = monitor_on_lanes()
    stream = locked_stream(sink, (2, 3))
    stream.to_slot_start(2, sink)
    stream.send(control_flit(), (2, 3))
    stream.run(4, sink)
    stream.on = (3,)
    stream.run(lanes.BLOCK_PERIOD + 10, sink)
    assert monitor.counts["cut_short"] == 1
    assert monitor.errors


def test_monitor_fails_a_cut_without_a_block_after_it():
    monitor, sink = monitor_on_lanes()
    stream = locked_stream(sink, (0, 1, 2, 3))
    stream.to_slot_start(4, sink)
    stream.send(control_flit(), (0, 1, 2, 3))
    stream.run(4, sink)
    stream.on = (0, 1)
    stream.run(20, sink)
    monitor.finish_cuts()
    assert monitor.errors


def cut_at_first_word(state):
    """A control flit at x2 on lanes 0 and 1 whose lane 0 leaves the allowed set in the slot's first
    cycle, as lanes 1 to 3 enter `state`. Returns the monitor and the cycle of the slot's first word."""
    monitor, sink = monitor_on_lanes()
    stream = locked_stream(sink, (0, 1))
    stream.to_slot_start(2, sink)
    stream.send(control_flit(), (0, 1))
    sink(*stream.step())
    stream.on = (1, 2, 3)
    stream.state = state
    first_word = monitor.cycle + 1
    stream.run(lanes.BLOCK_PERIOD, sink)
    monitor.finish_cuts()
    return monitor, first_word


def test_monitor_counts_a_flit_cut_at_its_first_word():
    monitor, first_word = cut_at_first_word(STATE_LOCK)
    assert not monitor.errors
    if monitor.counts["cut_short"] == 0:
        raise FirstWordCutUnreported("half a control flit left on lane 1 and the monitor counts no cut slot")
    assert monitor.counts["cut_short"] == 1
    cut = monitor.cut_flits[0]
    assert (cut["lanes"], cut["stopped"], cut["words"], cut["cycle"]) == ((0, 1), (0,), 0, first_word)
    assert cut["seq"] is None


@pytest.mark.xfail(
    raises=FirstWordCutUnreported,
    strict=True,
    reason="half a slot sent on a lane that left the allowed set before the slot began is not seen "
    "(known issues)",
)
def test_monitor_counts_a_flit_cut_before_its_first_word():
    # the stimulus of the first version of the case above: lane 0 leaves the allowed set before
    # the slot's first word, while the slot is sent on lanes 0 and 1
    monitor, sink = monitor_on_lanes()
    stream = locked_stream(sink, (0, 1))
    stream.to_slot_start(2, sink)
    stream.send(control_flit(), (0, 1))
    stream.on = (1, 2, 3)
    stream.state = STATE_LOCK
    stream.run(lanes.BLOCK_PERIOD, sink)
    monitor.finish_cuts()
    assert not monitor.errors
    if monitor.counts["cut_short"] == 0:
        raise FirstWordCutUnreported("half a control flit left on lane 1 and the monitor counts no cut slot")
    assert monitor.counts["cut_short"] == 1
    assert monitor.cut_flits[0]["lanes"] == (0, 1) and monitor.cut_flits[0]["stopped"] == (0,)


def test_monitor_fails_a_first_word_cut_while_the_link_stays_up():
    monitor, _ = cut_at_first_word(STATE_UP)
    assert monitor.counts["cut_short"] == 1
    assert any("next block shows state 4" in error for error in monitor.errors)


def test_first_word_cut_at_x4_keeps_the_header():
    # lanes 2 and 3 leave as lock begins, and slots 0 and 1 still carry both header bytes
    deframer, events, sink = deframer_events()
    stream = locked_stream(sink, ALL_LANES)
    stream.to_slot_start(4, sink)
    events.clear()
    stream.send(flit.build_flit(300, TYPE_PAYLOAD, LinkControl(KIND_ACK, 299), list(range(59)), 0), ALL_LANES)
    sink(*stream.step())
    stream.on = (0, 1)
    stream.run(20, sink)
    assert kinds(events) == ["cut"]
    _, slot_lanes, words, words_per_flit, stopped, header, since = events[-1]
    assert (slot_lanes, words, words_per_flit, stopped, since) == (ALL_LANES, 0, 8, (2, 3), 7)
    assert header == flit.flit_header(300, TYPE_PAYLOAD, 0)


def test_first_word_cut_of_filler_is_not_reported():
    deframer, events, sink = deframer_events()
    stream = locked_stream(sink, (0, 1))
    stream.to_slot_start(2, sink)
    sink(*stream.step())
    stream.on = (1,)
    stream.run(40, sink)
    assert not kinds(events)


def test_lane_on_but_not_locked_starts_no_slot():
    # lane 1 is switched on again before the slot and has no lock here, so the slot is not taken
    deframer, events, sink = deframer_events()
    stream = locked_stream(sink, (0,))
    stream.on = (0, 1)
    stream.to_slot_start(2, sink)
    stream.send(control_flit(), (0, 1))
    stream.run(40, sink)
    assert not kinds(events)


def monitor_with_outstanding(count):
    monitor = LaneMonitor("A->B", None, logging.getLogger("test_monitor"))
    monitor.next_seq = count
    return monitor


def deliver(monitor, kind, seq, arrival):
    monitor.deliver_link_control(LinkControl(kind, seq, (0, 0, 0, 0)), arrival)


def replay(monitor, seq, sent):
    monitor._take_link_control(sent)
    return monitor._classify_replay(seq, sent)


def test_selective_replay_needs_its_nak():
    monitor = monitor_with_outstanding(20)
    deliver(monitor, KIND_NAK, 7, 1000)
    assert replay(monitor, 7, 1000 + REACTION + 2) == "selective"
    assert monitor.counts["selective_replays"] == 1
    assert not monitor.errors

    # a second copy without a second NAK
    replay(monitor, 7, 1200)
    assert monitor.counts["unexplained_replays"] == 1
    assert monitor.errors


def test_goback_counted_when_an_ack_frees_its_first_flits():
    # go-back NAK 10, then an ACK of 29 before flit 10 leaves: the go-back goes on from 30
    monitor = monitor_with_outstanding(48)
    deliver(monitor, KIND_GOBACK, 10, 1000)
    deliver(monitor, KIND_ACK, 29, 1008)
    sent = 1030
    for seq in range(30, 48):
        assert replay(monitor, seq, sent) == "goback-flit"
        sent += 8
    assert monitor.counts["goback_replays"] == 1
    assert monitor.counts["goback_flits"] == 18
    assert monitor.counts["selective_replays"] == 0
    assert monitor.goback_next is None
    assert not monitor.errors


def test_second_goback_nak_during_a_moved_goback():
    # the go-back from 10 is moved to 30 by an ACK, then a go-back NAK of 30 starts a new one
    monitor = monitor_with_outstanding(48)
    deliver(monitor, KIND_GOBACK, 10, 1000)
    assert replay(monitor, 10, 1024) == "goback-flit"
    deliver(monitor, KIND_ACK, 29, 1030)
    sent = 1056
    for seq in range(30, 34):
        assert replay(monitor, seq, sent) == "goback-flit"
        sent += 8
    deliver(monitor, KIND_GOBACK, 30, sent - 8)
    deliver(monitor, KIND_ACK, 33, sent)
    for seq in range(34, 48):
        assert replay(monitor, seq, sent + 16) == "goback-flit"
        sent += 8
    assert monitor.counts["goback_replays"] == 2
    assert monitor.counts["selective_replays"] == 0
    assert not monitor.errors


def test_repeat_of_the_goback_in_progress_is_not_counted():
    monitor = monitor_with_outstanding(40)
    deliver(monitor, KIND_GOBACK, 10, 1000)
    assert replay(monitor, 10, 1024) == "goback-flit"
    deliver(monitor, KIND_GOBACK, 10, 1010)
    assert replay(monitor, 11, 1032) == "goback-flit"
    assert monitor.counts["goback_replays"] == 1


def test_goback_covers_queued_selective_replays():
    monitor = monitor_with_outstanding(40)
    deliver(monitor, KIND_NAK, 15, 1000)
    deliver(monitor, KIND_GOBACK, 12, 1004)
    sent = 1030
    for seq in range(12, 40):
        assert replay(monitor, seq, sent) == "goback-flit"
        sent += 8
    assert monitor.counts["selective_replays"] == 0
    assert monitor.counts["goback_replays"] == 1


def test_timer_goback_only_after_the_replay_timer():
    monitor = monitor_with_outstanding(10)
    monitor.replay_timeout = 1024
    deliver(monitor, KIND_ACK, 4, 1000)
    assert replay(monitor, 5, 1000 + REACTION + 1100) == "goback-timer"
    assert monitor.counts["goback_replays"] == 1
    assert not monitor.errors

    monitor = monitor_with_outstanding(10)
    monitor.replay_timeout = 1024
    deliver(monitor, KIND_ACK, 4, 1000)
    replay(monitor, 5, 1000 + REACTION + 300)
    assert monitor.errors


def goback_at_x1(monitor, start, first, count):
    """Flits `first` to `first + count - 1` of a running go-back, one x1 flit time apart from `start`.
    Returns the first word of the next flit."""
    sent = start
    for seq in range(first, first + count):
        assert replay(monitor, seq, sent) == "goback-flit"
        sent += 32
    return sent


def test_timer_goback_restarts_a_goback_that_outlasts_it():
    # x1 with 40 outstanding: the go-back from 10 needs 40 flit times, and the timer runs out after 32
    for timeout in (1024, None):
        monitor = monitor_with_outstanding(50)
        monitor.replay_timeout = timeout
        deliver(monitor, KIND_ACK, 9, 1000)
        start = 1000 + REACTION + 1100
        assert replay(monitor, 10, start) == "goback-timer"
        sent = goback_at_x1(monitor, start + 32, 11, 31)
        assert sent == start + 1024
        assert replay(monitor, 10, sent + 4) == "goback-timer"
        goback_at_x1(monitor, sent + 36, 11, 39)
        assert monitor.counts["goback_replays"] == 2
        assert monitor.goback_next is None
        assert not monitor.errors


def test_goback_nak_then_timer_goback_while_it_runs():
    monitor = monitor_with_outstanding(50)
    monitor.replay_timeout = 1024
    deliver(monitor, KIND_GOBACK, 10, 1000)
    start = 1000 + REACTION + 8
    assert replay(monitor, 10, start) == "goback-flit"
    sent = goback_at_x1(monitor, start + 32, 11, 32)
    assert replay(monitor, 10, sent + 4) == "goback-timer"
    assert monitor.counts["goback_replays"] == 2
    assert not monitor.errors


def test_goback_from_a_during_a_goback_needs_the_timer():
    for timeout in (1024, None):
        monitor = monitor_with_outstanding(50)
        monitor.replay_timeout = timeout
        deliver(monitor, KIND_ACK, 9, 1000)
        start = 1000 + REACTION + 1100
        assert replay(monitor, 10, start) == "goback-timer"
        sent = goback_at_x1(monitor, start + 32, 11, 20)
        assert replay(monitor, 10, sent) == "unexplained"
        assert monitor.errors


def test_ack_during_a_goback_restarts_the_timer():
    # the ACK of 14 frees flits and restarts the timer, so 15 cannot go back 1,024 cycles after the start
    monitor = monitor_with_outstanding(50)
    monitor.replay_timeout = 1024
    deliver(monitor, KIND_ACK, 9, 1000)
    start = 1000 + REACTION + 1100
    assert replay(monitor, 10, start) == "goback-timer"
    deliver(monitor, KIND_ACK, 14, start + 300)
    sent = goback_at_x1(monitor, start + 32, 11, 32)
    assert replay(monitor, 15, sent + 4) == "unexplained"
    assert monitor.errors


def test_replay_outside_any_goback_without_nak_fails():
    monitor = monitor_with_outstanding(30)
    deliver(monitor, KIND_ACK, 9, 1000)
    replay(monitor, 20, 1100)
    assert monitor.counts["unexplained_replays"] == 1


def test_nak_just_before_a_timer_goback():
    # the NAK of A reaches the transmitter too late for the replay that follows it
    monitor = monitor_with_outstanding(20)
    deliver(monitor, KIND_ACK, 9, 100)
    deliver(monitor, KIND_NAK, 10, 1000)
    assert replay(monitor, 10, 1008) == "goback-timer"
    assert replay(monitor, 11, 1016) == "goback-flit"
    assert (monitor.counts["goback_replays"], monitor.counts["selective_replays"]) == (1, 0)
    assert not monitor.errors


def test_stale_nak_of_a_before_a_timer_goback():
    # a second NAK of 10 comes while its replay is recent and is ignored, then the timer goes back
    monitor = monitor_with_outstanding(20)
    deliver(monitor, KIND_ACK, 9, 100)
    deliver(monitor, KIND_NAK, 10, 1000)
    assert replay(monitor, 10, 1000 + REACTION + 2) == "selective"
    deliver(monitor, KIND_NAK, 10, 1100)
    assert replay(monitor, 10, 2100) == "selective"
    assert replay(monitor, 11, 2108) == "goback-flit"
    assert (monitor.counts["goback_replays"], monitor.counts["selective_replays"]) == (1, 1)
    assert not monitor.errors


# Link-ups and the replay timer, with whole flits handed to the monitor at x4

WORDS_X4 = 8
TIMEOUT = 1024


def payload_flit(seq, ack):
    """Payload flit `seq` carrying one 2-dword class 0 message and the ACK of `ack`."""
    records = [framing.start(0), framing.position(1, 0), framing.PAD]
    payload = framing.place_directory(records, [seq, ack])
    return flit.build_flit(seq, TYPE_PAYLOAD, LinkControl(KIND_ACK, ack), payload, len(records))


class Sender:
    """A transmitter's flits and blocks as the monitor takes them, one flit time apart."""

    def __init__(self):
        self.monitor = LaneMonitor("A->B", Direction("A->B", random.Random(1)), logging.getLogger("test_monitor"))
        self.monitor.replay_timeout = TIMEOUT
        self.cycle = 100
        self.block(STATE_UP)

    def block(self, state):
        self.monitor._block(0, lanes.AlignBlock(lane=0, state=state, session=1))

    def send(self, clean):
        self.monitor._flit(clean, ALL_LANES, list(range(self.cycle, self.cycle + WORDS_X4)))
        self.cycle += WORDS_X4

    def new(self, count):
        for _ in range(count):
            self.send(payload_flit(self.monitor.next_seq, 0))

    def idle(self):
        self.send(flit.build_flit(self.monitor.next_seq, TYPE_IDLE, LinkControl(KIND_ACK, 0)))

    def replay(self, seq):
        self.send(payload_flit(seq, 0))
        return self.monitor.last_classified

    def wait(self, cycles):
        self.cycle += cycles

    def retrain(self, far_expected):
        """Leaves up, trains through check and comes up with the far end's expected number."""
        self.block(STATE_RETRAIN)
        self.monitor.far_expected(far_expected, self.cycle)
        self.wait(4 * lanes.BLOCK_PERIOD)
        for _ in range(4):
            self.send(control_flit())
        self.block(STATE_CHECK)
        self.block(STATE_UP)


@pytest.fixture
def sender(monkeypatch):
    """A Sender whose monitor keeps how it classed each replay."""
    original = LaneMonitor._classify_replay

    def classify(monitor, seq, sent):
        monitor.last_classified = original(monitor, seq, sent)
        return monitor.last_classified

    monkeypatch.setattr(LaneMonitor, "_classify_replay", classify)
    return Sender()


def quiet_link_up(sender):
    """Flits 0 to 9 leave, 0 to 4 are acknowledged, and a retrain follows. The far end expects 10,
    so the go-back at link-up frees 5 to 9 and sends nothing, and flit 10 leaves new."""
    sender.new(10)
    deliver(sender.monitor, KIND_ACK, 4, sender.cycle)
    sender.idle()
    sender.retrain(far_expected=10)
    sender.idle()
    sender.new(6)


def test_quiet_link_up_clears_the_link_up_label(sender):
    # a replay of A well before the timer can expire after the link-up explains nothing
    quiet_link_up(sender)
    sender.wait(300)
    assert sender.replay(10) == "unexplained"
    assert sender.monitor.errors
    assert sender.monitor.counts["quiet_link_ups"] == 1


def test_timer_goback_after_a_quiet_link_up(sender):
    quiet_link_up(sender)
    monitor = sender.monitor
    sender.wait(TIMEOUT + 64)
    assert sender.replay(10) == "goback-timer"
    assert sender.replay(11) == "goback-flit"
    assert monitor.counts["goback_replays"] == 1
    assert not monitor.errors


def test_goback_at_link_up_needs_no_timer(sender):
    # the far end expects 7, so the go-back at link-up sends 7 to 9
    sender.new(10)
    sender.retrain(far_expected=7)
    sender.idle()
    assert [sender.replay(seq) for seq in (7, 8, 9)] == ["goback-link-up", "goback-flit", "goback-flit"]
    sender.new(2)
    assert monitor_counts(sender, "quiet_link_ups", "goback_replays") == (0, 1)
    assert not sender.monitor.errors


def test_link_up_seen_from_control_flits_alone(sender):
    # the side leaves up and comes back with no block showing it in between
    sender.new(10)
    sender.monitor.far_expected(7, sender.cycle)
    sender.wait(4 * lanes.BLOCK_PERIOD)
    for _ in range(4):
        sender.send(control_flit())
    sender.idle()
    assert sender.replay(7) == "goback-link-up"
    assert not sender.monitor.errors


def monitor_counts(sender, *names):
    return tuple(sender.monitor.counts[name] for name in names)


def timer_then_retrain(sender, up_for):
    """Flits 0 to 9 leave and flit 4 is the last acknowledged. The side stays up with idle flits
    until `up_for` cycles after the ACK reached the transmitter, and then retrains."""
    sender.new(10)
    deliver(sender.monitor, KIND_ACK, 4, sender.cycle)
    acked = sender.cycle + REACTION
    while sender.cycle + WORDS_X4 <= acked + up_for:
        sender.idle()
    sender.retrain(far_expected=5)
    return sender.monitor.counts["timer_before_retrain"]


def test_retrain_as_the_timer_expires_may_hide_a_goback(sender):
    assert timer_then_retrain(sender, TIMEOUT) == 1


def test_retrain_before_the_timer_expires_hides_none(sender):
    assert timer_then_retrain(sender, TIMEOUT - 2 * REACTION - WORDS_X4) == 0


def test_timer_that_would_have_shown_its_goback_hides_none(sender):
    assert timer_then_retrain(sender, TIMEOUT + 4 * REACTION + 2 * WORDS_X4) == 0


def test_retrain_with_nothing_outstanding_hides_none(sender):
    sender.new(10)
    deliver(sender.monitor, KIND_ACK, 9, sender.cycle)
    for _ in range(TIMEOUT // WORDS_X4):
        sender.idle()
    sender.retrain(far_expected=10)
    assert sender.monitor.counts["timer_before_retrain"] == 0
