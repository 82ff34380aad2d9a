"""Transmitter replay rules, cycle by cycle, from the specification's transmitter table and the
protocol models' rules for the transmitter (7 to 12) and link-up (19).

One call of step() is one clock cycle. Link control, link commands, the timer, replay starts
and writes of the same cycle are applied together, with the precedence the specification
leaves open fixed as follows:
  * a link-up, retrain or session end in a cycle drops that cycle's link control uncounted;
  * session end, then retrain, then link-up;
  * a go-back (NAK, time-out or link-up) started in a cycle wins over the advance of a go-back
    replay started in the same cycle, and a freeing ACK moves the go-back's next number to A;
  * a go-back ends when its next number equals N as it was before the cycle's write, so a flit
    whose last beat is written in that cycle is not part of it;
  * the timer does not expire in a cycle with a freeing ACK, a go-back NAK or a link command,
    and a selective NAK in an expiry cycle is ignored (the go-back covers it);
  * a count that reaches the limit again while an escalation waits joins it, and the wait keeps
    its age.
"""

ACK = 1
NAK = 2
GOBACK = 3

# Stored CRC field: bytes 242-249 of the flit, bits 144-207 of the last beat
CRC_LOW = 144
CRC_MASK = ((1 << 64) - 1) << CRC_LOW

LINK_UP_STATE = 4

# The escalation goes out at the latest this many cycles after the cycle that brought the replay
# count to the limit (specification, Transmitter rules)
ESCALATION_WAIT = 128


class TxModel:
    def __init__(self, seq_bits=10, depth=64):
        self.space = 1 << seq_bits
        self.half = self.space >> 1
        self.depth = depth
        self.reset()

    def reset(self):
        self.A = 0
        self.N = 0
        self.gb_active = False
        self.gb_next = 0
        self.gb_from = 0
        self.queue = set()
        self.marks = {}  # seq -> cycle of its last replay start
        self.count = 0
        self.hold = None  # "start" or "send" while an escalation waits
        self.hold_age = 0
        self.timer = 0
        self.write_open = False
        self.abandoned = False
        self.now = 0

    # helpers
    def dist(self, a, b):
        return (a - b) % self.space

    def outstanding(self):
        return self.dist(self.N, self.A)

    def in_window(self, x):
        return self.dist(x, self.A) < self.outstanding()

    def recent(self, x, round_trip):
        return x in self.marks and self.now - self.marks[x] < round_trip

    def oldest_queued(self):
        if not self.queue:
            return None
        return min(self.queue, key=lambda s: self.dist(s, self.A))

    def offerable(self):
        """The flit that should be offered now, or None."""
        if self.gb_active:
            return self.gb_next
        return self.oldest_queued()

    def step(self, lc=None, link_up=None, retrain=False, session_end=False, link_is_up=True,
             start=None, last_taken=False, write_first=False, write_last=False, timeout=1024,
             limit=8, round_trip=160):
        """Apply one cycle. lc is (kind, seq) or None, link_up the far end's E or None, start the
        sequence number of a replay started in this cycle, last_taken whether the sequencer takes
        the last beat of a replay in this cycle. Returns the events of the cycle."""
        ev = {"selective": 0, "goback": 0, "timeout": 0, "escalation": 0, "ignored": 0,
              "protocol": 0, "discarded": 0, "start_kind": None}
        timeout = max(timeout, 1)
        limit = max(limit, 1)
        round_trip = max(round_trip, 1)
        A, N = self.A, self.N
        o = self.outstanding()
        command = link_up is not None or retrain or session_end
        if command:
            lc = None

        ack_frees = False
        goback_start = None  # (from, counted)
        nak_queue = None
        new_A = A

        # link control
        if lc is not None:
            kind, x = lc
            x %= self.space
            d = self.dist(x, A)
            if kind == ACK:
                if d < o:
                    ack_frees = True
                    new_A = (x + 1) % self.space
                elif x == (A - 1) % self.space:
                    pass
                elif self.dist(x, N) < self.half:
                    ev["protocol"] = 1
                else:
                    ev["ignored"] = 1
            elif kind == NAK:
                covered = self.gb_active and self.dist(x, self.gb_next) < self.dist(N, self.gb_next)
                if d < o and x not in self.queue and not self.recent(x, round_trip) and not covered:
                    nak_queue = x
                else:
                    ev["ignored"] = 1
            elif kind == GOBACK:
                if d < o and not (self.gb_active and x == self.gb_from):
                    goback_start = (x, True)
                    new_A = x
                else:
                    ev["ignored"] = 1

        # replay timer, judged on the state at the start of the cycle
        running = link_is_up and o != 0
        expired = (running and self.timer >= timeout - 1 and not ack_frees
                   and goback_start is None and not command)
        if expired:
            goback_start = (A, True)
            ev["timeout"] = 1
            if nak_queue is not None:
                nak_queue = None
                ev["ignored"] = 1

        # link-up: free before the far end's E and go back from it
        if link_up is not None and not session_end and not retrain:
            e = link_up % self.space
            if self.dist(e, A) <= o:
                new_A = e
            else:
                ev["protocol"] = 1
                e = A
            goback_start = (e, False) if e != N else None
            link_up_done = True
        else:
            link_up_done = False

        # replay start
        start_kind = None
        if start is not None:
            if self.gb_active and start == self.gb_next:
                start_kind = "goback"
            else:
                assert start in self.queue, f"start of {start} that is neither go-back nor queued"
                start_kind = "selective"
            ev["start_kind"] = start_kind

        # go-back next number
        gb_active = self.gb_active
        gb_next = self.gb_next
        gb_from = self.gb_from
        if start_kind == "goback":
            gb_next = (start + 1) % self.space
        if ack_frees and gb_active and self.dist(gb_next, A) <= self.dist(x, A):
            gb_next = (x + 1) % self.space
        if session_end or retrain:
            gb_active = False
        elif goback_start is not None:
            gb_active = True
            gb_next = gb_from = goback_start[0]
        elif link_up_done:
            gb_active = False
        elif gb_active and gb_next == N:
            gb_active = False

        # replay count
        increment = 0
        counted_selective = start_kind == "selective" and start == A and goback_start is None
        if goback_start is not None and goback_start[1]:
            increment += 1
        if counted_selective:
            increment += 1
        if ack_frees or retrain or session_end:
            count = 0
        else:
            count = min(self.count + increment, 15)

        # escalation: it waits for the last beat of the replay that reached the limit, or of the
        # first flit of the go-back that did
        cleared = retrain or session_end
        release = self.hold is not None and not cleared and (
            (self.hold == "send" and last_taken) or self.hold_age == ESCALATION_WAIT - 1)
        waiting = self.hold is not None and not release and not cleared
        if self.count < limit <= count:
            self.hold_age = self.hold_age + 1 if waiting else 1
            self.hold = "send" if counted_selective else "start"
        elif waiting:
            self.hold_age += 1
            if self.hold == "start" and start_kind == "goback":
                self.hold = "send"
        else:
            self.hold = None
            self.hold_age = 0
        if release:
            ev["escalation"] = 1

        # queue and marks
        queue = set(self.queue)
        if start_kind == "selective":
            queue.discard(start)
            ev["selective"] = 1
        if start is not None:
            self.marks[start] = self.now
        if write_first:
            queue.discard(N)
            self.marks.pop(N, None)
        if nak_queue is not None:
            queue.add(nak_queue)
        if goback_start is not None or link_up_done or retrain or session_end:
            queue = set()
        if retrain or session_end:
            self.marks = {}
        if goback_start is not None:
            ev["goback"] = 1

        # timer
        if not running or ack_frees or goback_start is not None:
            self.timer = 0
        else:
            self.timer = min(self.timer + 1, 0xFFFF)

        # window and writes
        new_N = N
        if session_end:
            ev["discarded"] = o
            new_A = new_N = 0
        elif write_last and not self.abandoned:
            new_N = (N + 1) % self.space
        if write_first:
            self.write_open = True
        elif write_last:
            self.write_open = False
        if write_last:
            self.abandoned = False
        elif session_end and (self.write_open or write_first):
            self.abandoned = True

        self.A, self.N = new_A, new_N
        self.gb_active, self.gb_next, self.gb_from = gb_active, gb_next, gb_from
        # a freed flit is no longer queued
        self.queue = {q for q in queue if self.in_window(q)}
        self.count = count
        self.now += 1
        assert self.outstanding() <= self.depth
        return ev


def stored_beats(beats):
    """A flit as the slot keeps it: um_replay_tb sends the inverted low 64 bits of the last beat
    as its CRC, and the slot holds that in the CRC field of the last beat."""
    last = beats[-1]
    crc = ~last & ((1 << 64) - 1)
    return list(beats[:-1]) + [(last & ~CRC_MASK) | (crc << CRC_LOW)]
