"""Receiver and transmitter replay decisions, event by event.

Time is in cycles and passed in by the caller. Sequence arithmetic is
modulo 1,024 with the half-range rule.
"""

from collections import deque

from .flit import KIND_ACK, KIND_GOBACK, KIND_NAK

SEQ_SPACE = 1024
HALF = 512
RETRY_DEPTH = 64
HOLD_DEPTH = 32
REPLAY_COUNT_MAX = 15
STUCK_ESCALATIONS = 4


def seq_add(a, b):
    return (a + b) % SEQ_SPACE


def seq_diff(a, b):
    """(a - b) mod 1024."""
    return (a - b) % SEQ_SPACE


def at_or_after(a, b):
    return seq_diff(a, b) < HALF


def after(a, b):
    return a != b and at_or_after(a, b)


class ReceiverModel:
    """E, H, R, the hold buffer, NAK marks and the queue of link control to send."""

    def __init__(self, round_trip=160, nak_timeout=512, auto_release=True):
        self.round_trip = round_trip
        self.nak_timeout = nak_timeout
        self.auto_release = auto_release
        self.reset()

    def reset(self):
        self.E = 0
        self.H = 0
        self.R = 0
        self.held = set()
        self.released = []
        self.nak_time = {}
        self.nak_queue = deque()
        self.goback_pending = None
        self.goback_sent_for = None
        self.bad_in_row = 0
        self.nak_history = []  # the last two flits' link control kinds
        self.timer_start = None
        self.counters = {
            "accepted": 0,
            "duplicates": 0,
            "hold_overflows": 0,
            "naks": 0,
            "gobacks": 0,
        }

    # helpers
    def missing(self):
        return self.E != self.H or self.E in self.nak_time

    def _nak(self, seq, now):
        self.nak_time[seq] = now
        if seq not in self.nak_queue:
            self.nak_queue.append(seq)
        if seq == self.E:
            self.timer_start = now

    def _goback(self, now):
        if self.goback_sent_for != self.E and self.goback_pending != self.E:
            self.goback_pending = self.E
            self.timer_start = now

    def _advance(self, now):
        self.E = seq_add(self.E, 1)
        while self.E in self.held:
            self.held.discard(self.E)
            self.E = seq_add(self.E, 1)
        for seq in list(self.nak_time):
            if not at_or_after(seq, self.E):
                del self.nak_time[seq]
        self.nak_queue = deque(s for s in self.nak_queue if at_or_after(s, self.E))
        if after(self.E, self.H):
            self.H = self.E
        self.timer_start = now
        if self.auto_release:
            self.release_to(self.E)

    def release_to(self, seq):
        while self.R != seq and at_or_after(seq, self.R):
            self.released.append(self.R)
            self.R = seq_add(self.R, 1)

    # events
    def good_payload(self, seq, now=0):
        """Returns 'accept', 'hold', 'overflow' or 'duplicate'."""
        self.bad_in_row = 0
        if seq == self.E:
            self.counters["accepted"] += 1
            self._advance(now)
            return "accept"
        if after(seq, self.E):
            if seq_diff(seq, self.R) >= HOLD_DEPTH:
                self.counters["hold_overflows"] += 1
                self._goback(now)
                return "overflow"
            if seq in self.held:
                self.counters["duplicates"] += 1
                return "duplicate"
            self.held.add(seq)
            self.counters["accepted"] += 1
            if at_or_after(seq, self.H):
                number = self.H
                while number != seq:
                    if number not in self.nak_time:
                        self._nak(number, now)
                    number = seq_add(number, 1)
                self.H = seq_add(seq, 1)
            return "hold"
        self.counters["duplicates"] += 1
        return "duplicate"

    def good_idle(self, announced, now=0):
        self.bad_in_row = 0
        if seq_diff(announced, self.R) > HOLD_DEPTH:
            self._goback(now)
        elif after(announced, self.H):
            number = self.H
            while number != announced:
                if number not in self.nak_time:
                    self._nak(number, now)
                number = seq_add(number, 1)
            self.H = announced
        for seq in list(self.nak_time):
            if at_or_after(seq, announced):
                del self.nak_time[seq]
        self.nak_queue = deque(s for s in self.nak_queue if not at_or_after(s, announced))

    def bad_flit(self, now=0):
        self.bad_in_row += 1
        k = self.bad_in_row
        if self.E in self.nak_time and now - self.nak_time[self.E] >= self.round_trip:
            self._nak(self.E, now)
            return self.E
        candidate = seq_add(self.H, k - 1)
        if candidate not in self.nak_time and seq_diff(candidate, self.R) < HOLD_DEPTH:
            self._nak(candidate, now)
            return candidate
        return None

    def tick(self, now):
        """NAK retry timer: NAK E again when it expires with E missing."""
        if not self.missing():
            self.timer_start = None
            return None
        if self.timer_start is None:
            self.timer_start = now
        if now - self.timer_start >= self.nak_timeout:
            self._nak(self.E, now)
            return self.E
        return None

    def next_link_control(self):
        """(kind, seq) for the next outgoing idle or payload flit."""
        if self.goback_pending is not None and self.goback_pending == self.E:
            self.goback_pending = None
            self.goback_sent_for = self.E
            self.counters["gobacks"] += 1
            choice = (KIND_GOBACK, self.E)
        elif self.nak_queue and not (
            len(self.nak_history) == 2 and all(k in (KIND_NAK, KIND_GOBACK) for k in self.nak_history)
        ):
            self.counters["naks"] += 1
            choice = (KIND_NAK, self.nak_queue.popleft())
        else:
            choice = (KIND_ACK, seq_diff(self.E, 1))
        self.nak_history = (self.nak_history + [choice[0]])[-2:]
        return choice


class TransmitterModel:
    """A, N, the retry buffer, selective and go-back replays, the replay timer and escalation."""

    def __init__(self, round_trip=160, replay_timeout=1024, escalate=8):
        self.round_trip = round_trip
        self.replay_timeout = replay_timeout
        self.escalate = escalate
        self.reset()

    def reset(self):
        """Session end."""
        self.A = 0
        self.N = 0
        self.retry = {}
        self.selective = set()
        self.goback_from = None
        self.goback_next = None
        self.replayed_at = {}
        self.replay_count = 0
        self.timer_start = None
        self.escalations = 0
        self.escalations_since_move = 0
        self.fatal = None
        self.counters = {
            "ignored": 0,
            "protocol_errors": 0,
            "replays_selective": 0,
            "replays_goback": 0,
            "timeouts": 0,
        }

    @property
    def outstanding(self):
        return seq_diff(self.N, self.A)

    # helpers
    def _free_to(self, new_a):
        if new_a != self.A:
            self.escalations_since_move = 0
        while self.A != new_a:
            self.retry.pop(self.A, None)
            self.A = seq_add(self.A, 1)
        self.selective = {s for s in self.selective if at_or_after(s, self.A)}
        if self.goback_next is not None and not at_or_after(self.goback_next, self.A):
            self.goback_next = self.A if self.A != self.N else None

    def _ignore(self, what):
        self.counters["ignored"] += 1
        return what

    def _recently_replayed(self, seq, now):
        last = self.replayed_at.get(seq)
        return last is not None and now - last < self.round_trip

    def _covered(self, seq):
        """Still to be sent by the go-back in progress."""
        start = self.goback_next
        return start is not None and seq_diff(seq, start) < seq_diff(self.N, start)

    def _start_goback(self, seq, now):
        self.goback_from = seq
        self.goback_next = seq
        self.timer_start = now
        self.counters["replays_goback"] += 1

    def _count_replay(self):
        before = self.replay_count
        self.replay_count = min(before + 1, REPLAY_COUNT_MAX)

        # a limit of zero acts as one
        if before < max(self.escalate, 1) <= self.replay_count:
            self.escalations += 1
            self.escalations_since_move += 1
            if self.escalations_since_move >= STUCK_ESCALATIONS:
                self.fatal = "REPLAY_STUCK"

    # events
    def receive(self, kind, seq, now=0):
        """Apply a received ACK, NAK or go-back. Returns what was done."""
        distance = seq_diff(seq, self.A)
        window = self.outstanding
        if kind == KIND_ACK:
            if distance < window:
                self._free_to(seq_add(seq, 1))
                self.timer_start = now
                self.replay_count = 0
                return "freed"
            if seq == seq_diff(self.A, 1):
                return "nothing"
            if at_or_after(seq, self.N):
                self.counters["protocol_errors"] += 1
                return "protocol_error"
            return self._ignore("ignored")
        if kind == KIND_NAK and distance < window:
            if seq in self.selective or self._recently_replayed(seq, now):
                return self._ignore("repeat")
            if self._covered(seq):
                return self._ignore("covered")
            self.selective.add(seq)
            return "queued"
        if kind == KIND_GOBACK and distance < window:
            if self.goback_from == seq and self.goback_next is not None:
                return self._ignore("repeat")
            self._free_to(seq)

            # every queued number left is at or after seq, so the go-back covers it
            self.selective = set()
            self._start_goback(seq, now)
            self._count_replay()
            return "goback"
        return self._ignore("ignored")

    def retrain(self):
        """Keeps the retry entries, A and N."""
        self.goback_from = None
        self.goback_next = None
        self.selective = set()
        self.replayed_at = {}
        self.replay_count = 0
        self.timer_start = None

    def link_up(self, far_expected, now=0):
        """Free every flit before the far end's expected number and go back from it. Returns
        'goback', 'nothing' or 'protocol_error' (nothing freed, go-back from A)."""
        result = "goback"
        if seq_diff(far_expected, self.A) <= self.outstanding:
            self._free_to(far_expected)
        else:
            self.counters["protocol_errors"] += 1
            result = "protocol_error"
        if self.outstanding:
            self._start_goback(self.A, now)
        elif result == "goback":
            result = "nothing"
        return result

    def tick(self, now):
        if not self.outstanding:
            self.timer_start = None
            return None
        if self.timer_start is None:
            self.timer_start = now
        if now - self.timer_start >= self.replay_timeout:
            self.counters["timeouts"] += 1
            self._start_goback(self.A, now)
            self._count_replay()
            return "timeout"
        return None

    def next_flit(self, payload_ready, now=0):
        """('replay', seq), ('payload', seq) or ('idle', N) at a flit boundary."""
        if self.goback_next is not None:
            seq = self.goback_next
            nxt = seq_add(seq, 1)
            self.goback_next = nxt if nxt != self.N else None
            self.replayed_at[seq] = now
            return ("replay", seq)
        if self.selective:
            seq = min(self.selective, key=lambda number: seq_diff(number, self.A))
            self.selective.discard(seq)
            self.replayed_at[seq] = now
            self.counters["replays_selective"] += 1
            if seq == self.A:
                self._count_replay()
            return ("replay", seq)
        if payload_ready and self.outstanding < RETRY_DEPTH:
            seq = self.N
            self.retry[seq] = now
            self.replayed_at.pop(seq, None)
            self.N = seq_add(self.N, 1)
            if self.timer_start is None:
                self.timer_start = now
            return ("payload", seq)
        return ("idle", self.N)
