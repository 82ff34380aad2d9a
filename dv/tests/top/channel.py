"""Lane channel between two links, and the lane monitor that checks every flit on it."""

import random
from collections import deque

import reedsolo

import modelpath  # noqa: F401
from model import fec, flit, framing, lanes
from model.crc import crc64_xz
from model.flit import KIND_ACK, KIND_GOBACK, KIND_NAK, TYPE_CONTROL, TYPE_IDLE, TYPE_PAYLOAD
from model.replay import ReceiverModel, at_or_after, seq_add, seq_diff

MASK64 = (1 << 64) - 1
LANE_LATENCY = 40
MAX_SKEW = 16
# Link control whose flit's last word reaches the transmitter's PHY inputs in cycle t is taken to
# be known for every flit whose first lane word leaves from t + REACTION on. At x4 a selective
# replay leaves 16 or more cycles after its NAK, and a new flit up to 11 cycles after a go-back NAK.
# We take the late end, because a replay that only link control from t + REACTION_EARLIEST on
# explains is still accepted.
REACTION = 16
REACTION_EARLIEST = 8
# A go-back's first flit leaves within this many cycles plus one flit time after the go-back starts
# (the retry buffer reads its first word, then the next flit boundary comes)
GOBACK_START = 16
# REPLAY_TIMER.REPLAY at reset. Only the timer starts a go-back from A while a go-back runs, so such
# a go-back is judged against this value where a test leaves replay_timeout unset. A test that sets a
# longer timer and leaves replay_timeout unset gets a looser check there.
REPLAY_TIMEOUT_AT_RESET = 1024

STATE_CHECK = 3
STATE_UP = 4


class Direction:
    """One direction of the channel: per-lane delay lines, skew, reversal, errors and dead lanes."""

    def __init__(self, name, rng, latency=LANE_LATENCY, skew=(0, 0, 0, 0), reversed_lanes=False):
        self.name = name
        self.rng = rng
        self.latency = latency
        self.skew = list(skew)
        self.reversed = reversed_lanes
        self.lines = [deque([(0, 1)] * (latency + skew[lane])) for lane in range(4)]
        self.masks = {}
        self.bit_error_rate = [0.0] * 4
        self.countdown = [None] * 4
        self.dead = {}  # lane -> set of "valid", "detect", "noise", "zero"
        # Some PHYs drop signal detect as soon as the far transmitter idles a lane
        self.idle_drops_detect = False
        self.block_faults = {}  # lane -> predicate on the block, or None for every block
        self.blocks_corrupted = 0
        self.cycle = 0
        self.bits_flipped = 0

    def set_bit_error_rate(self, rate, lanes_hit=(0, 1, 2, 3)):
        for lane in range(4):
            self.bit_error_rate[lane] = rate if lane in lanes_hit else 0.0
            self.countdown[lane] = self._gap(lane) if self.bit_error_rate[lane] else None

    def _gap(self, lane):
        rate = self.bit_error_rate[lane]
        # geometric gap between bit errors
        return int(self.rng.expovariate(rate)) if rate else None

    def add_mask(self, cycle, lane, mask):
        key = (cycle, lane)
        self.masks[key] = self.masks.get(key, 0) ^ (mask & MASK64)

    def kill(self, lane, how=("valid", "detect")):
        self.dead[lane] = set(how)

    def revive(self, lane):
        self.dead.pop(lane, None)

    def corrupt_blocks(self, lane, when=None):
        """Break the marker of every alignment block sent on `lane` (or those for which `when` holds)."""
        self.block_faults[lane] = when

    def heal_blocks(self, lane):
        self.block_faults.pop(lane, None)

    def push(self, words, idle):
        """Take the transmitter's words of this cycle. Returns the cycle number used as key."""
        cycle = self.cycle
        for lane in range(4):
            countdown = self.countdown[lane]
            if countdown is not None:
                mask = 0
                while countdown < 64:
                    mask |= 1 << countdown
                    countdown += 1 + self._gap(lane)
                self.countdown[lane] = countdown - 64
                if mask:
                    self.add_mask(cycle, lane, mask)
            if lane in self.block_faults and lanes.AlignBlock.valid(words[lane]):
                when = self.block_faults[lane]
                if when is None or when(lanes.AlignBlock.decode(words[lane])):
                    # one marker bit, so the block fails its marker and its CRC-8
                    self.add_mask(cycle, lane, 1)
                    self.blocks_corrupted += 1
            self.lines[lane].append((words[lane], cycle, idle >> lane & 1))
        self.cycle += 1
        return cycle

    def pop(self):
        """Words for the receiver: (data as 256-bit int, valid mask, signal detect mask)."""
        data = 0
        valid = 0
        detect = 0
        for lane in range(4):
            entry = self.lines[lane].popleft()
            if len(entry) == 2:
                word, mask, idle = 0, 0, 1
            else:
                word, cycle, idle = entry
                mask = self.masks.pop((cycle, lane), 0)
                if mask:
                    self.bits_flipped += bin(mask).count("1")
            word ^= mask
            out_lane = 3 - lane if self.reversed else lane
            how = self.dead.get(lane)
            lane_valid = 1
            lane_detect = 0 if idle and self.idle_drops_detect else 1
            if how:
                if "noise" in how:
                    word = self.rng.getrandbits(64)
                if "zero" in how:
                    word = 0
                if "valid" in how:
                    lane_valid = 0
                if "detect" in how:
                    lane_detect = 0
            data |= word << (64 * out_lane)
            valid |= lane_valid << out_lane
            detect |= lane_detect << out_lane
        return data, valid, detect


class MonitorError(AssertionError):
    pass


class LaneMonitor:
    """Checks one direction at the transmitter's lanes and judges each flit as the receiver must.

    `tx` names the sending side and `rx` the receiving side. `peer` is the
    monitor of the opposite direction, which delivers the ACKs and NAKs that
    this transmitter receives.
    """

    def __init__(self, name, channel, log, grace=64, check_galois=None):
        self.name = name
        self.channel = channel
        self.log = log
        self.grace = grace
        self.check_galois = check_galois
        self.deframer = lanes.Deframer()
        self.codec = reedsolo.RSCodec(nsym=2, fcr=0, prim=0x11D, generator=2, c_exp=8)
        self.peer = None
        self.policies = []
        self.errors = []
        # codewords for galois, kept once each (runs of idle flits repeat them)
        self.galois_rows = {0: set(), 1: set(), 2: set()}
        self.correction_rows = {}
        self.word_cycles = None
        self.cycle = 0
        self.counts = {
            "flits": 0,
            "payload": 0,
            "idle": 0,
            "control": 0,
            "new_payload": 0,
            "replayed": 0,
            "bad": 0,
            "uncorrectable": 0,
            "crc_errors": 0,
            "corrected_bytes": 0,
            "acks": 0,
            "naks": 0,
            "gobacks": 0,
            "naks_delivered": 0,
            "gobacks_delivered": 0,
            "max_outstanding": 0,
            "session_resets": 0,
            "selective_replays": 0,
            "goback_replays": 0,
            "goback_flits": 0,
            "unexplained_replays": 0,
            "cut_short": 0,
            "quiet_link_ups": 0,
            "timer_before_retrain": 0,
        }
        self.payload_times = []
        self.events = []
        # slots cut short by lanes switched off, and those still waiting for a block to show the state
        self.cut_flits = []
        self.cuts_unconfirmed = []
        # losses, replays and NAKs of this direction's payload flits, for the go-back log
        self.recent = deque(maxlen=64)
        self.far_block = None
        self.state = None
        self.receiver = ReceiverModel(auto_release=True)
        self.wire_before = [[] for _ in range(4)]
        self.trace = None
        # REPLAY_TIMER.REPLAY in cycles, where a test wants go-backs without a NAK checked against it
        self.replay_timeout = None
        self.new_session()

    # sequence and session tracking
    def new_session(self):
        # messages of earlier sessions stay on record for the end-of-test stream check
        for msg_class, messages in enumerate(getattr(self, "wire_messages", [[]] * 4)):
            self.wire_before[msg_class] += messages
        self.next_seq = 0
        self.acked = 0  # A: the oldest unacknowledged as delivered to the transmitter
        self.ack_times = deque()
        self.sent_payload = {}
        self.acked_early = 0
        self.decoder = framing.FlitDecoder()
        self.wire_messages = [[] for _ in range(4)]
        # our transmitter as the link control delivered to it leaves it: its A, queued selective
        # replays, go-back in progress and last restart of the replay timer
        self.inbox = deque()
        self.tx_acked = 0
        self.requests = set()
        self.goback_start = None
        self.goback_next = None
        # replay timer restarts as bounds for the timer checks: `timer_restart` at or before the
        # transmitter's restart, shifted to the lanes as a flit leaving then would be, and
        # `timer_latest` at or after it
        self.timer_restart = None
        self.timer_latest = None
        self.linked_up = False
        # first word and width of the first and of the latest idle or payload flit since the side
        # last came up, None while it is not up
        self.up_since = None
        self.last_up_flit = None
        self.last_selective = None
        # first failed copy of each payload flit not yet released, as the receiver's PHY saw it
        self.failed_at = {}
        self.last_ack = None
        self.session = None
        self.up_seen = False

    def fail(self, text):
        message = f"{self.name} cycle {self.cycle}: {text}"
        self.errors.append(message)
        self.log.error(message)

    def observe(self, words, idle, cycle):
        self.cycle = cycle
        for event in self.deframer.push(words, idle):
            if event[0] == "block":
                self._block(event[1], event[2])
            elif event[0] == "flit":
                active = event[3]
                words_per_flit = 32 // len(active)
                self._flit(event[1], active, list(range(cycle - words_per_flit + 1, cycle + 1)))
            elif event[0] == "cut":
                self._cut(*event[1:], idle)
        if self.cuts_unconfirmed:
            self._confirm_cuts(words, idle)

    def _confirm_cuts(self, words, idle):
        """The first block after a cut, on any lane that is on, locked here or not, shows the state the
        side went to. Check needs two far blocks received after lock, so no block sent within a block
        period of leaving check or up can show check or up."""
        if idle & 0xF == 0xF:
            # every lane off: disabled or in reset
            self.cuts_unconfirmed = []
            return
        blocks = [lanes.AlignBlock.decode(words[lane]) for lane in range(4)
                  if not idle >> lane & 1 and lanes.AlignBlock.valid(words[lane])]
        if not blocks:
            return
        state = blocks[0].state
        if state in (STATE_CHECK, STATE_UP):
            for cut in self.cuts_unconfirmed:
                self.fail(
                    f"slot on lanes {list(cut['lanes'])} from cycle {cut['cycle']} cut short by lanes "
                    f"{list(cut['stopped'])} switched off, and the next block shows state {state}"
                )
        self.cuts_unconfirmed = []

    def _cut(self, active, words, words_per_flit, stopped, header, since, idle):
        """A slot whose lanes stopped before its last word. A lane switched off goes idle at once, even
        within a flit, and that happens to a lane of the slot only as the side leaves check or up: every
        lane on disabling or reset, or the lanes outside the allowed set on entering lock, retrain or
        failed. That can be the slot's first cycle, since the slot starts on the lanes of the cycle
        before. A slot lane that is still on must carry the slot to its end."""
        self.counts["cut_short"] += 1
        cut = {
            "cycle": self.cycle - since,
            "lanes": active,
            "words": words,
            "words_per_flit": words_per_flit,
            "stopped": stopped,
            "seq": None if header is None else header & 0x3FF,
            "type": None if header is None else header >> 10 & 3,
        }
        self.cut_flits.append(cut)
        shown = "header lost" if header is None else f"header seq {cut['seq']} type {cut['type']}"
        what = f"slot on lanes {list(active)} from cycle {cut['cycle']} ({shown})"
        self.log.info(f"{self.name}: {what} cut short after {words} of {words_per_flit} words, lanes {list(stopped)} off")
        if cut["type"] == TYPE_PAYLOAD:
            self.recent.append((self.cycle + LANE_LATENCY, "cut", cut["seq"], False))
        still_on = [lane for lane in stopped if not idle >> lane & 1]
        if still_on:
            self.fail(f"{what} stopped after {words} of {words_per_flit} words on lanes {still_on} that are still on")
        elif idle & 0xF != 0xF:
            self.cuts_unconfirmed.append(cut)

    def finish_cuts(self):
        """Every slot cut short while some lanes stayed on must be followed by a block."""
        for cut in self.cuts_unconfirmed:
            self.fail(
                f"slot on lanes {list(cut['lanes'])} from cycle {cut['cycle']} cut short, and no block "
                "followed to show that the side left check or up"
            )
        self.cuts_unconfirmed = []

    def _block(self, lane, block):
        if block.reserved:
            self.fail(f"block on lane {lane} has reserved bits {block.reserved:#x}")
        if block.lane != lane:
            self.fail(f"transmit lane {lane} sends lane number {block.lane}")
        previous = self.session
        self.session = block.session
        if block.state != STATE_UP and self.state == STATE_UP:
            self._leave_up()
        self.state = block.state
        # a short session can end before any of its blocks shows it, so idle or payload flits since
        # the last session start also count as a session
        if block.session == 0 and (previous == 1 or self.up_seen):
            self.counts["session_resets"] += 1
            self.new_session()
            self.session = 0
            if self.peer is not None:
                self.peer.receiver_session_end()
        # link-up frees flits before the far end's advertised expected number
        if self.peer is not None and block.state in (2, 3):
            self.peer.far_expected(block.expected_seq, self.cycle)

    def receiver_session_end(self):
        self.receiver = ReceiverModel(auto_release=True)

    def far_expected(self, expected, cycle):
        """The far end's expected number as advertised in its blocks."""
        if at_or_after(expected, self.acked) and seq_diff(expected, self.acked) <= seq_diff(
            self.next_seq, self.acked
        ):
            self.ack_times.append((cycle + LANE_LATENCY, expected))
            self._early(expected)
        self.inbox.append((cycle + LANE_LATENCY, "expected", expected))

    def _error_pattern(self, active, cycles):
        words_per_flit = 32 // len(active)
        stamps = cycles[-words_per_flit:]
        masks = [[self.channel.masks.get((cycle, lane), 0) for cycle in stamps] for lane in active]
        if not any(any(row) for row in masks):
            return None
        return lanes.unstripe(masks)

    def _flit(self, clean, active, cycles):
        counts = self.counts
        counts["flits"] += 1
        self._check_encoding(clean)
        parsed = flit.parse_flit(clean)
        info = {"parsed": parsed, "active": active, "cycles": list(cycles[-32 // len(active) :])}
        for policy in self.policies:
            policy(self, info)
        pattern = self._error_pattern(active, cycles)
        if pattern is None:
            judged = flit.Judgement(True, False, False, [], clean)
        else:
            received = bytes(a ^ b for a, b in zip(clean, pattern))
            judged = flit.check_flit(received)
            self._check_correction(received, clean, judged)
        arrival = cycles[-1] + LANE_LATENCY
        if not judged.good:
            if parsed.flit_type == TYPE_PAYLOAD:
                self._failed(parsed.seq, active, cycles[-1])
            counts["bad"] += 1
            counts["uncorrectable"] += judged.uncorrectable
            counts["crc_errors"] += judged.crc_error
        else:
            counts["corrected_bytes"] += len(judged.corrected_positions)
        kind = parsed.flit_type
        if kind == TYPE_CONTROL:
            # control flits come only in check, so a side that was up has left up, even one whose
            # blocks never showed it
            if self.up_since is not None:
                self._leave_up()
            counts["control"] += 1
            if parsed.seq or parsed.records or parsed.link_control.encode() or any(parsed.payload_dwords):
                self.fail("control flit with non-zero fields")
            return
        if kind not in (TYPE_PAYLOAD, TYPE_IDLE):
            self.fail(f"reserved flit type {kind}")
            return
        self.up_seen = True
        if self.up_since is None:
            self._link_up(cycles[0], len(cycles))
        self.last_up_flit = (cycles[0], len(cycles))
        self._retire_acks(cycles[0] + LANE_LATENCY)
        control = parsed.link_control
        if control.kind == 0:
            self.fail(f"{'payload' if kind == TYPE_PAYLOAD else 'idle'} flit with link control kind none")
        self._check_link_control(control, arrival)
        if self.peer is not None and control.kind in (KIND_NAK, KIND_GOBACK):
            self.peer.recent.append((arrival, "NAK" if control.kind == KIND_NAK else "go-back NAK", control.seq, judged.good))
        if judged.good and self.peer is not None:
            # a flit rewritten on the channel delivers its rewritten link control
            received = control if pattern is None else flit.parse_flit(judged.flit).link_control
            self.peer.deliver_link_control(received, arrival)
        self._take_link_control(cycles[0])
        if kind == TYPE_IDLE:
            counts["idle"] += 1
            self._trace_flit("idle", parsed, judged.good)
            if parsed.records or any(parsed.payload_dwords):
                self.fail("idle flit with records or payload")
            if parsed.seq != self.next_seq:
                self.fail(f"idle announces {parsed.seq}, next payload number is {self.next_seq}")
            if judged.good:
                self.receiver.good_idle(parsed.seq, arrival)
            else:
                self.receiver.bad_flit(arrival)
            return
        counts["payload"] += 1
        if parsed.seq != self.next_seq or not judged.good:
            self.recent.append((arrival, "replay" if parsed.seq != self.next_seq else "new", parsed.seq, judged.good))
        what = self._payload(parsed, clean, arrival, cycles[0])
        self._trace_flit(what, parsed, judged.good)
        if judged.good:
            self.receiver.good_payload(parsed.seq, arrival)
        else:
            self.receiver.bad_flit(arrival)

    def _failed(self, seq, active, last_word):
        """Keep the cycle in which the last word of a lost flit was at the receiver's PHY inputs. The
        testbench's cycle count runs one ahead of the channel's."""
        receiver = self.receiver
        if not at_or_after(seq, receiver.E) or seq in receiver.held or seq in self.failed_at:
            return
        skew = max(self.channel.skew[lane] for lane in active)
        self.failed_at[seq] = last_word + 1 + self.channel.latency + skew

    def _payload(self, parsed, clean, arrival, sent):
        seq = parsed.seq
        body = clean[0:2] + clean[6:242]
        self._retire_acks(sent + LANE_LATENCY)
        if seq == self.next_seq:
            if self.linked_up:
                # no go-back shows after this link-up, and none can start before the next one
                self.linked_up = False
                self.counts["quiet_link_ups"] += 1
            if self.tx_acked == self.next_seq:
                # the replay timer starts with the first flit outstanding
                self._restart_timer(sent, later_only=True)
            self.counts["new_payload"] += 1
            self.payload_times.append(arrival)
            self.sent_payload[seq] = body
            self.next_seq = seq_add(seq, 1)
            outstanding = seq_diff(self.next_seq, self.acked_early)
            self.counts["max_outstanding"] = max(self.counts["max_outstanding"], outstanding)
            if outstanding > 64:
                self.fail(f"{outstanding} flits outstanding (A={self.acked_early}, N={self.next_seq})")
            self._decode_wire(parsed)
            return "new"
        self.counts["replayed"] += 1
        what = self._classify_replay(seq, sent)
        if seq_diff(seq, self.acked) >= seq_diff(self.next_seq, self.acked):
            self.fail(f"payload {seq} replayed after its ACK or never sent (A={self.acked}, N={self.next_seq})")
            return what
        if self.sent_payload.get(seq) != body:
            self.fail(f"replay of {seq} differs from the original")
        return what

    def _classify_replay(self, seq, sent):
        """Counts a replayed flit as part of a go-back or as a selective replay, by the transmitter rules.
        A go-back starts when a go-back NAK reaches the transmitter, whether or not any of its flits
        leave before ACKs free them, and it owns the replays from its next number up to N. Any other
        replay needs a selective NAK that reached the transmitter since the flit last left, or it is a
        go-back from A started by the replay timer or at link-up."""
        what = self._goback_or_selective(seq, sent)
        if what is not None:
            return what
        cause = self._goback_without_nak(seq, sent)
        if cause is not None:
            self._log_recent(f"go-back replay from {seq} ({cause})")
            self._start_goback(seq, sent, cause)
            self._in_goback(seq)
            self.counts["goback_flits"] += 1
            return f"goback-{cause}"

        # link control that may just have reached the transmitter
        self._take_link_control(sent + REACTION - REACTION_EARLIEST)
        what = self._goback_or_selective(seq, sent)
        if what is not None:
            return what

        # A NAK of A that the transmitter ignored as recently replayed leaves a request behind, so
        # the first flit of a go-back from A can pass for a selective replay. Its second flit shows it.
        previous = self.last_selective
        if previous is not None and previous[2] is not None and seq == seq_add(previous[0], 1):
            if self.goback_next is None:
                self.counts["selective_replays"] -= 1
                self._start_goback(previous[0], previous[1], previous[2])
                self._in_goback(previous[0])
                self._in_goback(seq)
                self.counts["goback_flits"] += 2
                self.last_selective = None
                return "goback-flit"

        self._log_recent(f"unexplained replay of {seq}")
        self.fail(
            f"replay of {seq} that no selective NAK, go-back NAK, replay timer or link-up explains "
            f"(A={self.tx_acked}, N={self.next_seq})"
        )
        self.counts["unexplained_replays"] += 1
        return "unexplained"

    def _goback_without_nak(self, seq, sent):
        """'timer' or 'link-up' when a go-back from A may start at `sent` without a go-back NAK. The
        replay timer runs on through a go-back, which restarts it when it starts, so a go-back that
        outlasts the timer is followed by a go-back from A before it ends."""
        if seq != self.tx_acked:
            return None
        if self.goback_next is not None:
            timeout = REPLAY_TIMEOUT_AT_RESET if self.replay_timeout is None else self.replay_timeout
            if self.timer_restart is None or sent - self.timer_restart < timeout - REACTION:
                return None
            return "timer"
        if self.linked_up:
            return "link-up"
        if self.replay_timeout is not None and self.timer_restart is not None:
            if sent - self.timer_restart < self.replay_timeout - REACTION:
                return None
        return "timer"

    def _goback_or_selective(self, seq, sent):
        if self._in_goback(seq):
            self.counts["goback_flits"] += 1
            return "goback-flit"
        if seq in self.requests:
            self.last_selective = (seq, sent, self._goback_without_nak(seq, sent))
            self.requests.discard(seq)
            self.counts["selective_replays"] += 1
            return "selective"
        return None

    def _in_goback(self, seq):
        running = self.goback_next
        if running is None or seq_diff(seq, running) >= seq_diff(self.next_seq, running):
            return False
        self.goback_next = seq_add(seq, 1)
        if self.goback_next == self.next_seq:
            self.goback_next = None
        return True

    def _start_goback(self, seq, when, cause):
        self.counts["goback_replays"] += 1
        self.goback_start = seq
        self.goback_next = seq if seq != self.next_seq else None
        self.requests = {number for number in self.requests if not at_or_after(number, seq)}
        # the go-back at link-up restarted the timer at the link-up
        if cause != "link-up":
            self._restart_timer(when)
        self.linked_up = False
        self.trace_note(f"go-back from {seq} ({cause})")

    def _free_to(self, number):
        self.tx_acked = number
        self.requests = {seq for seq in self.requests if at_or_after(seq, number)}
        if self.goback_next is not None and not at_or_after(self.goback_next, number):
            self.goback_next = number if number != self.next_seq else None

    def _take_link_control(self, now):
        """Applies the link control that has reached the transmitter by the time a flit that leaves
        in cycle `now` is chosen."""
        while self.inbox and self.inbox[0][0] + REACTION <= now:
            arrival, kind, seq = self.inbox.popleft()
            when = arrival + REACTION
            window = seq_diff(self.next_seq, self.tx_acked)
            distance = seq_diff(seq, self.tx_acked)
            if kind == "expected":
                if distance <= window:
                    self._free_to(seq)
            elif kind == KIND_ACK:
                if distance < window:
                    self._free_to(seq_add(seq, 1))
                    self._restart_timer(when)
            elif kind == KIND_NAK:
                if distance < window and not self._in_goback_range(seq):
                    self.requests.add(seq)
            elif kind == KIND_GOBACK:
                if distance < window and not (self.goback_next is not None and seq == self.goback_start):
                    self._free_to(seq)
                    self._log_recent(f"go-back from {seq} (NAK)")
                    self._start_goback(seq, when, "NAK")

    def _in_goback_range(self, seq):
        running = self.goback_next
        return running is not None and seq_diff(seq, running) < seq_diff(self.next_seq, running)

    def _restart_timer(self, when, later_only=False):
        # link control is taken in late, so a restart can be older than the last one kept
        if not later_only:
            self.timer_restart = when if self.timer_restart is None else max(self.timer_restart, when)
        self.timer_latest = when if self.timer_latest is None else max(self.timer_latest, when)

    def _link_up(self, first_word, words_per_flit):
        """The first idle or payload flit after training. The go-back at link-up restarts the replay
        timer within a flit time before this flit leaves."""
        self.up_since = first_word
        self.timer_restart = first_word - words_per_flit
        self.timer_latest = first_word

    def _timer_may_have_expired(self):
        """Whether a replay-timer go-back may have started before the side left up and been cleared by
        the retrain before its first flit left. The side left up after its last flit began and before
        the next flit boundary. A go-back started earlier would have shown its first flit. The link
        control that reached the transmitter before that boundary is taken in first."""
        if self.last_up_flit is None or self.replay_timeout is None or self.timer_restart is None:
            return False
        first_word, words_per_flit = self.last_up_flit
        boundary = first_word + words_per_flit
        self._take_link_control(boundary)
        if self.tx_acked == self.next_seq:
            return False
        earliest = self.timer_restart + self.replay_timeout - REACTION
        latest = self.timer_latest + self.replay_timeout + GOBACK_START + words_per_flit
        return earliest <= boundary and first_word < latest

    def _leave_up(self):
        """A retrain or session end clears the go-back, the selective queue and the replay timer, and
        the transmitter goes back from A at the next link-up."""
        if self._timer_may_have_expired():
            self.counts["timer_before_retrain"] += 1
            self.trace_note("left up where a replay-timer go-back may have started unseen")
        self.goback_next = None
        self.goback_start = None
        self.requests = set()
        self.linked_up = True
        self.up_since = None
        self.last_up_flit = None
        self.timer_restart = None
        self.timer_latest = None

    def _trace_flit(self, what, parsed, good):
        if self.trace is None:
            return
        control = parsed.link_control
        kind = {KIND_ACK: "ack", KIND_NAK: "nak", KIND_GOBACK: "goback"}.get(control.kind, "none")
        self.trace.write(
            f"{self.cycle} {self.name} {what} {parsed.seq} {kind} {control.seq} {'good' if good else 'bad'} "
            f"A={self.acked} A'={self.acked_early} N={self.next_seq} E={self.receiver.E} H={self.receiver.H}\n"
        )

    def trace_note(self, text):
        if self.trace is not None:
            self.trace.write(f"{self.cycle} {self.name} {text}\n")

    def _log_recent(self, what):
        since = self.cycle + LANE_LATENCY - 800
        events = ", ".join(
            f"{cycle} {kind} {number}{'' if good else ' (bad)'}" for cycle, kind, number, good in self.recent if cycle >= since
        )
        self.log.info(f"{self.name}: {what} at {self.cycle + LANE_LATENCY}, after: {events}")

    def _decode_wire(self, parsed):
        records = framing.read_directory(parsed.payload_dwords, parsed.records)
        try:
            committed = self.decoder.decode(records, parsed.payload_dwords)
        except framing.DecodeError as error:
            self.fail(f"flit {parsed.seq} breaks the decoding rules: {error}")
            return
        count = len(records)
        last = framing.last_data_dword(count)
        raw = parsed.raw
        for index in range(count, 16):
            if raw[241 - index] and 241 - index > 6 + 4 * last + 3:
                self.fail(f"flit {parsed.seq} directory byte {index} not zero")
        for msg_class, dwords in committed:
            self.wire_messages[msg_class].append(dwords)

    def _early(self, new_acked):
        if at_or_after(new_acked, self.acked_early) and seq_diff(new_acked, self.acked_early) <= seq_diff(
            self.next_seq, self.acked_early
        ):
            self.acked_early = new_acked

    def _retire_acks(self, now):
        while self.ack_times and self.ack_times[0][0] + self.grace <= now:
            _, new_acked = self.ack_times.popleft()
            if at_or_after(new_acked, self.acked) and seq_diff(new_acked, self.acked) <= seq_diff(
                self.next_seq, self.acked
            ):
                self.acked = new_acked

    def deliver_link_control(self, control, arrival):
        """A good flit from the far end carried this link control to our transmitter."""
        self.inbox.append((arrival, control.kind, control.seq))
        if control.kind == KIND_ACK:
            window = seq_diff(self.next_seq, self.acked)
            if seq_diff(control.seq, self.acked) < window:
                self.ack_times.append((arrival, seq_add(control.seq, 1)))
                self._early(seq_add(control.seq, 1))
        elif control.kind == KIND_GOBACK:
            self.counts["gobacks_delivered"] += 1
            window = seq_diff(self.next_seq, self.acked)
            if seq_diff(control.seq, self.acked) < window:
                self.ack_times.append((arrival, control.seq))
                self._early(control.seq)
        elif control.kind == KIND_NAK:
            self.counts["naks_delivered"] += 1

    def _check_link_control(self, control, arrival):
        """The receiver of this direction's far end sends link control about our flits."""
        # this monitor's flits carry the link control of the transmitting side's receiver,
        # which is judged by the peer monitor
        peer = self.peer
        if peer is None:
            return
        receiver = peer.receiver
        if control.kind == KIND_ACK:
            self.counts["acks"] += 1
            if not at_or_after(receiver.E, seq_add(control.seq, 1)):
                self.fail(f"ACK {control.seq} before flit {control.seq} was received in order (E={receiver.E})")
        elif control.kind == KIND_NAK:
            self.counts["naks"] += 1
        elif control.kind == KIND_GOBACK:
            self.counts["gobacks"] += 1

    def _check_encoding(self, clean):
        if fec.rs_encode_flit(clean) != clean:
            self.fail("check symbols wrong")
        if not flit.parse_flit(clean).crc_ok:
            self.fail("CRC wrong")
        for index in range(3):
            positions = fec.CODEWORD_INDICES[index]
            codeword = bytes(clean[p] for p in positions)
            if bytes(self.codec.encode(codeword[:-2])) != codeword:
                self.fail(f"codeword {index} check symbols disagree with reedsolo")
            self.galois_rows[index].add(codeword)

    def _check_correction(self, received, clean, judged):
        for index in range(3):
            positions = fec.CODEWORD_INDICES[index]
            codeword = bytes(received[p] for p in positions)
            try:
                reference = bytes(self.codec.decode(codeword)[1])
                reference_ok = True
            except reedsolo.ReedSolomonError:
                reference_ok = False
            ours_ok = not judged_uncorrectable(received, index)
            if ours_ok != reference_ok:
                self.fail(f"codeword {index}: model and reedsolo disagree on correctability")
            elif ours_ok and bytes(judged.flit[p] for p in positions) != reference:
                self.fail(f"codeword {index}: model and reedsolo correct differently")
            # galois takes the codewords that were hit, since it is slow
            if any(received[p] != clean[p] for p in positions):
                self.correction_rows[(index, codeword)] = ours_ok

    def finish_galois(self):
        """Cross-check every encoded codeword and every correction with galois."""
        if self.check_galois is None:
            return
        self.check_galois(self)


def apply_flit_pattern(monitor, info, pattern):
    """XOR a 256-byte pattern onto a flit observed by `monitor` while its words are still on the channel."""
    active = info["active"]
    words = lanes.stripe(pattern, len(active))
    for slot, lane in enumerate(active):
        for index, cycle in enumerate(info["cycles"]):
            if words[slot][index]:
                monitor.channel.add_mask(cycle, lane, words[slot][index])


def forge_link_control(monitor, info, kind, seq):
    """Rewrite the link control of an observed idle or payload flit into a valid flit with ACK, NAK or
    go-back `seq`, keeping its credits. The scrambler is additive, so the XOR of the two clean flits
    applied on the lanes gives the receiver exactly the rewritten flit with a good CRC and FEC."""
    parsed = info["parsed"]
    clean = parsed.raw
    control = flit.LinkControl(kind, seq, parsed.link_control.credits)
    body = bytearray(clean[:242])
    body[2:6] = control.encode().to_bytes(4, "little")
    body += crc64_xz(bytes(body)).to_bytes(8, "little") + bytes(6)
    forged = fec.rs_encode_flit(bytes(body))
    apply_flit_pattern(monitor, info, bytes(a ^ b for a, b in zip(clean, forged)))
    return forged


def fail_crc(monitor, info, position=3):
    """Make an observed flit fail only its CRC: one changed byte with the check symbols recomputed, so
    every codeword arrives clean."""
    clean = info["parsed"].raw
    changed = bytearray(clean)
    changed[position] ^= 0x01
    changed = fec.rs_encode_flit(bytes(changed))
    apply_flit_pattern(monitor, info, bytes(a ^ b for a, b in zip(clean, changed)))


def judged_uncorrectable(received, index):
    positions = fec.CODEWORD_INDICES[index]
    return not fec.decode_codeword([received[p] for p in positions])[2]


def galois_checker():
    import time

    import numpy as np

    from model.references import galois_rs

    field, code = galois_rs()
    # Per codeword, galois takes about 2 ms to encode and 40 ms to decode when it calculates in
    # Python, and 10 ms to decode once compiled, but compiling costs about 25 s. We compile only
    # when that is cheaper for the rows at hand.
    compiled = []

    def choose_mode(encodes, decodes):
        if compiled or 0.002 * encodes + 0.040 * decodes < 25 + 0.010 * decodes:
            return
        field.compile("jit-lookup")
        compiled.append(True)

    def check(monitor):
        started = time.monotonic()
        encodes = sum(len(rows) for rows in monitor.galois_rows.values())
        choose_mode(encodes, len(monitor.correction_rows))

        # encoding
        for index, rows in monitor.galois_rows.items():
            if not rows:
                continue
            array = np.array([list(row) for row in sorted(rows)])
            encoded = np.array(code.encode(field(array[:, :-2])))
            for row in np.flatnonzero((encoded != array).any(axis=1))[:3]:
                monitor.fail(f"codeword {index} check symbols disagree with galois: {bytes(array[row]).hex()}")

        # corrections, batched by codeword length
        by_length = {}
        for (index, codeword), ours_ok in monitor.correction_rows.items():
            by_length.setdefault(len(codeword), []).append((index, codeword, ours_ok))
        for rows in by_length.values():
            array = np.array([list(codeword) for _, codeword, _ in rows])
            decoded, counts = code.decode(field(array), output="codeword", errors=True)
            decoded = np.array(decoded)
            for (index, codeword, ours_ok), fixed, count in zip(rows, decoded, np.array(counts)):
                count = int(count)
                galois_ok = count > 0 or (count == 0 and fec.syndromes(codeword) == (0, 0))
                if galois_ok != ours_ok:
                    monitor.fail(f"codeword {index}: model and galois disagree on correctability")
                elif ours_ok and [int(v) for v in fixed] != fec.decode_codeword(codeword)[0]:
                    monitor.fail(f"codeword {index}: model and galois correct differently")
        monitor.galois_summary = (
            f"{encodes} codewords encoded and {len(monitor.correction_rows)} corrections checked with galois "
            f"in {time.monotonic() - started:.1f} s{' (compiled)' if compiled else ''}"
        )
        monitor.log.info(f"{monitor.name}: {monitor.galois_summary}")

    return check
