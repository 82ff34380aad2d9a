"""Receiver rules, cycle by cycle, and the flit and CRC helpers of the receive checker tests."""

SEQ_SPACE = 1024
HALF = 512
WINDOW = 32
FLIT_BYTES = 256
BEAT_BYTES = 32
BEATS = 8
CRC_COVERED = 242
CRC_BYTE = 242

TYPE_PAYLOAD, TYPE_IDLE, TYPE_CONTROL, TYPE_RESERVED = 0, 1, 2, 3
LC_NONE, LC_ACK, LC_NAK, LC_GOBACK = 0, 1, 2, 3
STATE_CHECK, STATE_UP, STATE_RETRAIN = 3, 4, 5

CRC64_POLY = 0x42F0E1EBA9EA3693


def _reflect(value, width):
    out = 0
    for _ in range(width):
        out = (out << 1) | (value & 1)
        value >>= 1
    return out


_POLY_R = _reflect(CRC64_POLY, 64)


def crc64_xz(data):
    """CRC-64/XZ bit by bit from the ECMA-182 polynomial."""
    crc = (1 << 64) - 1
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (_POLY_R if crc & 1 else 0)
    return crc ^ ((1 << 64) - 1)


assert crc64_xz(b"123456789") == 0x995DC9BBDF1939FA


def dist(a, b):
    """(a - b) mod 1024."""
    return (a - b) % SEQ_SPACE


def at_or_after(a, b):
    return dist(a, b) < HALF


def make_flit(rng, flit_type, seq, lc_kind=LC_ACK, lc_seq=0, records=None):
    """A framed flit: header, link control, random payload and directory, CRC; FEC bytes zero."""
    data = bytearray(FLIT_BYTES)
    if flit_type == TYPE_PAYLOAD:
        if records is None:
            records = rng.randrange(16)
        for index in range(6, 242):
            data[index] = rng.getrandbits(8)
    else:
        records = 0
    if flit_type == TYPE_CONTROL:
        seq, lc_kind, lc_seq = 0, LC_NONE, 0
    header = seq | (flit_type << 10) | (records << 12)
    credits = rng.getrandbits(20)
    link_ctrl = lc_kind | (lc_seq << 2) | (credits << 12)
    data[0:2] = header.to_bytes(2, "little")
    data[2:6] = link_ctrl.to_bytes(4, "little")
    data[CRC_BYTE : CRC_BYTE + 8] = crc64_xz(bytes(data[:CRC_COVERED])).to_bytes(8, "little")
    return bytes(data)


class Received:
    """One flit slot as the decoder hands it over: raw beats, the result and corrected beats."""

    def __init__(self, good, corrections=(), raw_errors=(), uncorrectable=False, lanes=None):
        self.good = bytes(good)
        raw = bytearray(good)
        for position, value in corrections:
            raw[position] ^= value
        for position, value in raw_errors:
            raw[position] ^= value
        self.raw = bytes(raw)
        fixed = bytearray(raw)
        for position, value in corrections:
            fixed[position] ^= value
        self.corrected = bytes(fixed)
        self.corrections = list(corrections)
        self.uncorrectable = uncorrectable
        self.lanes = lanes if lanes is not None else [0, 0, 0, 0]
        self.crc_ok = crc64_xz(self.corrected[:CRC_COVERED]) == int.from_bytes(
            self.corrected[CRC_BYTE : CRC_BYTE + 8], "little"
        )
        header = int.from_bytes(self.corrected[0:2], "little")
        self.seq = header & 0x3FF
        self.type = (header >> 10) & 3
        self.records = header >> 12
        self.link_ctrl = int.from_bytes(self.corrected[2:6], "little")
        self.directory = [self.corrected[241 - r] for r in range(15)]

    def beat(self, data, index):
        return int.from_bytes(data[BEAT_BYTES * index : BEAT_BYTES * (index + 1)], "little")

    def result_fields(self):
        fixed = [0, 0, 0]
        position = [0, 0, 0]
        value = [0, 0, 0]
        for pos, val in self.corrections:
            codeword = pos % 3
            fixed[codeword] = 1
            position[codeword] = pos
            value[codeword] = val
        return fixed, position, value


def corrupt(rng, good, kind):
    """Received copy of `good`: 'clean', 'fixed' (FEC corrections), 'crc' (fails the CRC) or 'unc'.

    A 'crc' flit carries corrections and one more byte error that the decoder missed or
    miscorrected, somewhere in bytes 0-249, so the corrected flit differs from the sent one.
    """
    corrections = []
    raw_errors = []
    lanes = [rng.randrange(4) for _ in range(4)]
    if kind in ("fixed", "crc"):
        for codeword in rng.sample(range(3), rng.randrange(1, 4)):
            position = rng.randrange(codeword, FLIT_BYTES, 3)
            corrections.append((position, rng.randrange(1, 256)))
    if kind in ("crc", "unc"):
        raw_errors.append((rng.randrange(CRC_BYTE + 8), rng.randrange(1, 256)))
    return Received(good, corrections, raw_errors, kind == "unc", lanes)


class ReceiverModel:
    """Receiver rules, stepped once per cycle in the order the specification gives them."""

    def __init__(self, round_trip=160, nak_timeout=512):
        self.round_trip = round_trip
        self.nak_timeout = nak_timeout
        self.reset()

    def reset(self):
        self.E = 0
        self.H = 0
        self.held = set()
        self.marks = {}
        self.pending = set()
        self.goback_pending = False
        self.goback_sent = False
        self.bad_run = 0
        self.timer = 0
        self.history = [False, False]
        self.offer = (LC_ACK, SEQ_SPACE - 1)
        self.last_offer = self.offer
        self.sent_offer = self.offer
        self.last_naked = set()
        self.last_goback_raised = False
        self.last_cleared = False

    def choose(self):
        if self.goback_pending:
            return (LC_GOBACK, self.E)
        if self.pending and self.history != [True, True]:
            oldest = min(self.pending, key=lambda x: dist(x, self.E))
            return (LC_NAK, oldest)
        return (LC_ACK, dist(self.E, 1))

    def _nak(self, number, now):
        self.marks[number] = now
        self.pending.add(number)
        self._naked.add(number)

    def _nak_range(self, first, stop, now):
        number = first
        while number != stop:
            if number not in self.marks:
                self._nak(number, now)
            number = (number + 1) % SEQ_SPACE

    def _goback_once(self):
        if not self.goback_sent:
            self.goback_pending = True
            self.goback_sent = True
            self._goback_raised = True

    def _clear(self):
        self.held = set()
        self.marks = {}
        self.pending = set()
        self.goback_pending = False
        self.goback_sent = False
        self.bad_run = 0

    def step(
        self, now, state_up, taken, flit=None, release=0, retrain=False, session_end=False, state_fault=False
    ):
        """One cycle. `flit` is (Received, judged, up_at_result) when V1 holds a flit this cycle.

        `taken` is the sequencer's report, which names the choice offered two cycles before,
        because the sequencer registers the choice once more before placing it into beat 0.
        `state_fault` is RECEIVE_STATE in this cycle, which keeps the offer.
        Returns (offer during this cycle, report or None, write flag).
        """
        offer = self.offer
        next_offer = offer if state_fault else self.choose()
        self._naked = set()
        self._goback_raised = False
        start_e = self.E
        expected_advanced = False
        report = None
        write = False
        judged = flit is not None and flit[1] and not retrain and not session_end

        # A take counts as if seen in the cycle its beat left, so what that cycle queued,
        # raised or cleared wins over it
        if taken:
            kind, seq = self.sent_offer
            if kind == LC_NAK and dist(seq, self.E) < WINDOW and seq not in self.last_naked:
                self.pending.discard(seq)
            if kind == LC_GOBACK and not self.last_goback_raised:
                self.goback_pending = False
            if not self.last_cleared:
                self.history = [self.history[1], kind in (LC_NAK, LC_GOBACK)]

        running = state_up and (self.E != self.H or self.E in self.marks)
        limit = max(self.nak_timeout, 1)
        fire = running and self.timer >= limit - 1

        if session_end:
            self._clear()
            self.E = 0
            self.H = 0
            self.history = [False, False]
        elif retrain:
            self._clear()
            self.H = self.E
            self.history = [False, False]
        elif judged:
            received, _, up = flit
            report, write, expected_advanced = self._judge(received, up, release, now)
        elif fire:
            self._nak(self.E, now)

        if (
            retrain
            or session_end
            or not running
            or expected_advanced
            or start_e in self._naked
            or self._goback_raised
        ):
            self.timer = 0
        elif not fire:
            self.timer += 1
        self.offer = next_offer
        self.sent_offer = self.last_offer
        self.last_offer = offer
        self.last_naked = self._naked
        self.last_goback_raised = self._goback_raised
        self.last_cleared = retrain or session_end
        return offer, report, write

    def _judge(self, received, up, release, now):
        report = {
            "good_control": 0,
            "good_traffic": 0,
            "bad_flit": 0,
            "corrected_valid": 0,
            "lane_corrected": [0, 0, 0, 0],
            "lane_uncorrectable": [0, 0, 0, 0],
            "received": 0,
            "uncorrectable": 0,
            "crc_error": 0,
            "duplicate": 0,
            "hold_overflow": 0,
            "protocol_error": 0,
            "rx_lc": None,
        }
        write = False
        advanced = False
        passed = not received.uncorrectable and received.crc_ok
        report["corrected_valid"] = int(passed)
        if passed:
            report["lane_corrected"] = list(received.lanes)
        else:
            # A rejected flit is charged to every lane with a corrected byte
            report["lane_uncorrectable"] = [int(count > 0) for count in received.lanes]
        bad = not passed or received.type == TYPE_RESERVED
        if bad:
            report["bad_flit"] = 1
            report["uncorrectable"] = int(received.uncorrectable)
            report["crc_error"] = int(not received.uncorrectable and not received.crc_ok)
            report["protocol_error"] = int(passed)
            if up:
                self.bad_run = min(self.bad_run + 1, WINDOW)
                if self.E in self.marks and now - self.marks[self.E] >= max(self.round_trip, 1):
                    self._nak(self.E, now)
                else:
                    candidate = (self.H + self.bad_run - 1) % SEQ_SPACE
                    if candidate not in self.marks and dist(candidate, release) < WINDOW:
                        self._nak(candidate, now)
            return report, write, advanced
        if received.type == TYPE_CONTROL:
            report["good_control"] = 1
            return report, write, advanced
        report["good_traffic"] = 1
        report["rx_lc"] = received.link_ctrl
        self.bad_run = 0
        s = received.seq
        if received.type == TYPE_PAYLOAD:
            after = at_or_after(s, self.E)
            if after and dist(s, release) >= WINDOW:
                report["hold_overflow"] = 1
                self._goback_once()
            elif s == self.E:
                report["received"] = 1
                write = True
                advanced = True
                old = self.E
                self.E = (self.E + 1) % SEQ_SPACE
                while self.E in self.held:
                    self.held.discard(self.E)
                    self.E = (self.E + 1) % SEQ_SPACE
                for number in list(self.marks):
                    if not at_or_after(number, self.E):
                        del self.marks[number]
                self.pending = {x for x in self.pending if at_or_after(x, self.E)}
                if dist(self.H, old) < dist(self.E, old):
                    self.H = self.E
                self.goback_pending = False
                self.goback_sent = False
            elif after and s not in self.held:
                report["received"] = 1
                write = True
                self.held.add(s)
                self.pending.discard(s)
                if at_or_after(s, self.H):
                    self._nak_range(self.H, s, now)
                    self.H = (s + 1) % SEQ_SPACE
            else:
                report["duplicate"] = 1
        else:
            n = s
            if dist(n, release) > WINDOW:
                self._goback_once()
            else:
                if n != self.H and at_or_after(n, self.H):
                    self._nak_range(self.H, n, now)
                    self.H = n
                for number in list(self.marks):
                    if at_or_after(number, n):
                        del self.marks[number]
                self.pending = {x for x in self.pending if not at_or_after(x, n)}
        return report, write, advanced


class FarTransmitter:
    """The far end's transmitter, enough of it to answer our NAKs and ACKs with replays."""

    def __init__(self, rng, start=0, depth=64):
        self.rng = rng
        self.A = start
        self.N = start
        self.depth = depth
        self.goback_next = None
        self.selective = []
        self.flits = {}

    def receive(self, kind, seq):
        outstanding = dist(self.N, self.A)
        offset = dist(seq, self.A)
        if kind == LC_ACK and offset < outstanding:
            while self.A != (seq + 1) % SEQ_SPACE:
                self.flits.pop(self.A, None)
                self.A = (self.A + 1) % SEQ_SPACE
            if self.goback_next is not None and not at_or_after(self.goback_next, self.A):
                self.goback_next = self.A
            if self.goback_next == self.N:
                self.goback_next = None
            self.selective = [x for x in self.selective if at_or_after(x, self.A)]
        elif kind == LC_NAK and offset < outstanding:
            if seq not in self.selective:
                self.selective.append(seq)
        elif kind == LC_GOBACK and offset < outstanding:
            if self.goback_next != seq:
                while self.A != seq:
                    self.flits.pop(self.A, None)
                    self.A = (self.A + 1) % SEQ_SPACE
                self.goback_next = seq
                self.selective = []

    def next_flit(self, want_new):
        """(type, seq) of the next flit to send."""
        if self.goback_next is not None:
            seq = self.goback_next
            self.goback_next = (seq + 1) % SEQ_SPACE
            if self.goback_next == self.N:
                self.goback_next = None
            return TYPE_PAYLOAD, seq
        if self.selective:
            return TYPE_PAYLOAD, self.selective.pop(0)
        if want_new and dist(self.N, self.A) < self.depth:
            seq = self.N
            self.N = (self.N + 1) % SEQ_SPACE
            self.flits[seq] = True
            return TYPE_PAYLOAD, seq
        return TYPE_IDLE, self.N


def random_kind(rng, error_rate):
    roll = rng.random()
    if roll < error_rate * 0.5:
        return "unc"
    if roll < error_rate:
        return "crc"
    if roll < error_rate + 0.2:
        return "fixed"
    return "clean"


