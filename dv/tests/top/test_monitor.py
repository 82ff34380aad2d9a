"""Replay classification of the lane monitor, driven with link control and replays by hand."""

import logging

import modelpath  # noqa: F401
from channel import REACTION, LaneMonitor
from model.flit import KIND_ACK, KIND_GOBACK, KIND_NAK, LinkControl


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
