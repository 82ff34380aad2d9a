"""Flit framing model for the unpacker tests: a receiver decoder and a transmitter, from the
specification's message framing rules."""

import random
from collections import deque

CLASSES = 4
FLIT_BYTES = 256
BEAT_BYTES = 32
BEATS = FLIT_BYTES // BEAT_BYTES
PAYLOAD_DWORDS = 59
MAX_RECORDS = 15
DIRECTORY_TOP = 241
MIN_DWORDS = 2
MAX_DWORDS = 128
ROW_DWORDS = 8
ROWS_PER_CLASS = 128
START_ROWS = 16

# Header: sequence number in bits 9:0, flit type in bits 11:10
SEQ_BITS = 10
SEQ_MODULO = 1 << SEQ_BITS
TYPE_SEQ_MASK = (1 << (SEQ_BITS + 2)) - 1
PAYLOAD_TYPE, IDLE_TYPE = 0, 1
CRC_BYTE = 242
CRC_BYTES = 8
CRC64_POLY_REFLECTED = 0xC96C5795D7870F42
CRC64_MASK = (1 << 64) - 1

RESERVED, PAUSE, ABORT, PAD, START = 59, 60, 61, 62, 63

# Fatal cause bits, as in FATAL_CAUSE
BAD_LENGTH, MALFORMED, NO_MESSAGE, BEYOND_CREDIT, CREDIT_OVERFLOW, RECEIVE_STATE, REPLAY_STUCK, TRANSMIT_STATE = (
    1 << i for i in range(8)
)
# The transmitter's causes leave the receive path sound, so decoding goes on after them
RECEIVE_SIDE = BAD_LENGTH | MALFORMED | NO_MESSAGE | BEYOND_CREDIT | CREDIT_OVERFLOW | RECEIVE_STATE


def record(msg_class, code):
    return (msg_class << 6) | code


def last_data_dword(count):
    return PAYLOAD_DWORDS - 1 - (count + 3) // 4


def crc64_xz(data):
    """CRC-64/XZ, bit by bit: reflected, initial value and final XOR all ones."""
    crc = CRC64_MASK
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ CRC64_POLY_REFLECTED if crc & 1 else crc >> 1
    return crc ^ CRC64_MASK


def build_flit(records, data, seq=0):
    """Payload flit bytes for a directory and data dwords (bytes past the data area are zero),
    with the CRC of bytes 0-241 in bytes 242-249. The FEC bytes stay zero."""
    assert len(records) <= MAX_RECORDS
    flit = bytearray(FLIT_BYTES)
    header = seq | (len(records) << 12)
    flit[0:2] = header.to_bytes(2, "little")
    for index, dword in enumerate(data):
        flit[6 + 4 * index : 10 + 4 * index] = dword.to_bytes(4, "little")
    for index, value in enumerate(records):
        flit[DIRECTORY_TOP - index] = value
    flit[CRC_BYTE : CRC_BYTE + CRC_BYTES] = crc64_xz(flit[:CRC_BYTE]).to_bytes(CRC_BYTES, "little")
    return bytes(flit)


def renumber(flit, seq, flit_type=PAYLOAD_TYPE):
    """The flit under another sequence number and type, with its CRC made good again."""
    renumbered = bytearray(flit)
    header = int.from_bytes(flit[0:2], "little") & ~TYPE_SEQ_MASK
    header |= flit_type << SEQ_BITS | seq % SEQ_MODULO
    renumbered[0:2] = header.to_bytes(2, "little")
    crc = crc64_xz(renumbered[:CRC_BYTE])
    renumbered[CRC_BYTE : CRC_BYTE + CRC_BYTES] = crc.to_bytes(CRC_BYTES, "little")
    return bytes(renumbered)


def flit_beats(flit):
    """Beats as integers plus the release sideband (record count, directory)."""
    count = flit[1] >> 4
    directory = 0
    for index in range(MAX_RECORDS):
        directory |= flit[DIRECTORY_TOP - index] << (8 * index)
    beats = [int.from_bytes(flit[BEAT_BYTES * b : BEAT_BYTES * (b + 1)], "little") for b in range(BEATS)]
    return beats, count, directory


class Decoder:
    """Receiver side of the framing rules. A directory error rejects the whole flit, any other
    error stops decoding at the message where it was found. Delivered messages are lists of
    dwords per class."""

    def __init__(self):
        self.delivered = [[] for _ in range(CLASSES)]
        self.rows_allowed = None
        self.reset()

    def reset(self):
        self.open = [None] * CLASSES
        self.open_segment = None
        self.fatal = 0
        self.stopped = False
        self.rows_opened = [0] * CLASSES

    def session_end(self):
        self.reset()

    def directory_error(self, records, last):
        count = len(records)
        codes = [value & 63 for value in records]
        previous_position = None
        for index, code in enumerate(codes):
            if code == RESERVED:
                return MALFORMED
            if code == START and index != 0:
                return MALFORMED
            if code in (PAUSE, ABORT):
                if index + 1 >= count or codes[index + 1] > 58:
                    return MALFORMED
            if code == PAD:
                if index != count - 1 or index == 0 or codes[index - 1] > 58:
                    return MALFORMED
                if codes[index - 1] >= last:
                    return MALFORMED
            if code <= 58:
                if code > last:
                    return MALFORMED
                if previous_position is not None and code <= previous_position:
                    return MALFORMED
                previous_position = code
        if (count == 0 or codes[0] != START) and self.open_segment is None:
            return NO_MESSAGE
        return 0

    def append(self, msg_class, dwords):
        message = self.open[msg_class]
        if message is None:
            message = []
            self.open[msg_class] = message
        for dword in dwords:
            if len(message) % ROW_DWORDS == 0:
                self.rows_opened[msg_class] += 1
                if self.rows_allowed is not None and self.rows_opened[msg_class] > self.rows_allowed[msg_class]:
                    return BEYOND_CREDIT
            message.append(dword)
        if len(message) > MAX_DWORDS:
            return BAD_LENGTH
        return 0

    def fail(self, cause):
        self.fatal |= cause
        self.open = [None] * CLASSES

    def stop(self):
        """A fatal cause of another unit: open messages are dropped and nothing more is decoded
        until the session ends."""
        self.stopped = True
        self.open = [None] * CLASSES

    def block_cause(self, cause):
        """A fatal cause raised by another unit of the block."""
        if cause & RECEIVE_SIDE:
            self.stop()

    def decode(self, flit, beats=BEATS):
        """Messages that end in a flit are delivered once the whole flit has passed the release
        check. With fewer beats the flit stopped early and never gets a verdict, so none of its
        messages is delivered, and the rest of the flit never comes."""
        ended = []
        self._decode(flit, beats, ended)
        if beats == BEATS:
            for msg_class, message in ended:
                self.delivered[msg_class].append(message)

    def decode_failed(self):
        """A flit that fails the release check: nothing of it or of any later flit is delivered,
        and the open messages are dropped."""
        self.fatal |= RECEIVE_STATE
        self.open = [None] * CLASSES
        self.stopped = True

    def _decode(self, flit, beats, ended):
        if self.fatal or self.stopped:
            return
        usable = BEAT_BYTES * beats // 4 - 3 if beats < BEATS else PAYLOAD_DWORDS
        count = flit[1] >> 4
        records = [flit[DIRECTORY_TOP - r] for r in range(count)]
        last = last_data_dword(count)
        data = [int.from_bytes(flit[6 + 4 * d : 10 + 4 * d], "little") for d in range(PAYLOAD_DWORDS)]
        error = self.directory_error(records, last)
        if error:
            self.fail(error)
            return
        index = 0
        if count and records[0] & 63 == START:
            current = records[0] >> 6
            index = 1
        else:
            current = self.open_segment
        first_unused = 0
        modifier = None
        padded = False
        while index < count:
            msg_class, code = records[index] >> 6, records[index] & 63
            index += 1
            if code in (PAUSE, ABORT):
                modifier = code
                continue
            if code == PAD:
                padded = True
                break
            if code > usable:
                return
            error = self.append(current, data[first_unused : code + 1])
            if error:
                self.fail(error)
                return
            if modifier == ABORT:
                self.open[current] = None
            elif modifier != PAUSE:
                message = self.open[current]
                if len(message) < MIN_DWORDS:
                    self.fail(BAD_LENGTH)
                    return
                ended.append((current, message))
                self.open[current] = None
            modifier = None
            first_unused = code + 1
            if code < last:
                current = msg_class
        if beats < BEATS:
            return
        if not padded and first_unused <= last:
            error = self.append(current, data[first_unused : last + 1])
            if error:
                self.fail(error)
                return
            self.open_segment = current
        else:
            self.open_segment = None


class Message:
    def __init__(self, dwords, abort_after=None):
        self.dwords = dwords
        self.abort = abort_after is not None
        self.send_length = abort_after if self.abort else len(dwords)
        self.sent = 0

    @property
    def rows(self):
        return -(-self.send_length // ROW_DWORDS)


class Transmitter:
    """Packs queued messages into payload flits by the transmitter framing rules: round robin at
    segment boundaries among classes with an open message or 16 rows of credit, pauses, aborts
    and pads, and every record count matched to its data area. With `stay` set it keeps the
    current class at a segment boundary while that class can send, an encoding that the decoding
    rules accept as well."""

    def __init__(self, rng, pause_chance=0.0, switch_chance=0.0, check_credit=True):
        self.rng = rng
        self.pause_chance = pause_chance
        self.switch_chance = switch_chance
        self.check_credit = check_credit
        self.stay = False
        self.queues = [deque() for _ in range(CLASSES)]
        self.reset()

    def reset(self):
        for queue in self.queues:
            queue.clear()
        self.current = [None] * CLASSES
        self.open_segment = None
        self.credit_rows = [0] * CLASSES
        self.next_class = 0
        self.sent_messages = [[] for _ in range(CLASSES)]
        self.seq = 0

    def queue(self, msg_class, dwords, abort_after=None):
        self.queues[msg_class].append(Message(dwords, abort_after))

    def grant(self, msg_class, rows):
        self.credit_rows[msg_class] += rows

    def can_send(self, msg_class):
        if self.current[msg_class] is not None:
            return True
        if not self.queues[msg_class]:
            return False
        return not self.check_credit or self.credit_rows[msg_class] >= START_ROWS

    def pick(self, exclude=None):
        for step in range(CLASSES):
            msg_class = (self.next_class + step) % CLASSES
            if msg_class != exclude and self.can_send(msg_class):
                self.next_class = (msg_class + 1) % CLASSES
                return msg_class
        if exclude is not None and self.can_send(exclude):
            return exclude
        return None

    def idle(self):
        return not any(self.queues) and all(m is None for m in self.current)

    def has_work(self):
        return any(self.can_send(c) for c in range(CLASSES))

    def _snapshot(self):
        # Messages popped during a failed attempt go back unsent
        self._popped = []
        touched = [m for m in self.current if m is not None]
        return (
            list(self.current),
            [(m, m.sent) for m in touched],
            [deque(q) for q in self.queues],
            self.open_segment,
            list(self.credit_rows),
            self.next_class,
            [list(s) for s in self.sent_messages],
        )

    def _restore(self, snapshot):
        current, sent, queues, open_segment, credit, next_class, sent_messages = snapshot
        self.current = current
        for message, count in sent:
            message.sent = count
        for message in self._popped:
            message.sent = 0
        for queue, saved in zip(self.queues, queues):
            queue.clear()
            queue.extend(saved)
        self.open_segment = open_segment
        self.credit_rows = credit
        self.next_class = next_class
        self.sent_messages = sent_messages

    def _fill(self, capacity):
        """Greedy fill of `capacity` data dwords; returns (records, data, segments)."""
        records, data, segments = [], [], []
        current = self.open_segment
        if current is None or (self.rng.random() < self.switch_chance and self.has_work()):
            chosen = self.pick()
            if chosen is None:
                if current is None:
                    return None
            else:
                current = chosen
                records.append(record(current, START))
        while True:
            message = self.current[current]
            if message is None:
                message = self.queues[current].popleft()
                self._popped.append(message)
                self.current[current] = message
                self.credit_rows[current] -= message.rows
            remaining = message.send_length - message.sent
            space = capacity - len(data)
            take = min(remaining, space)
            pause = False
            if take >= 2 and self.rng.random() < self.pause_chance:
                take = self.rng.randint(1, take - 1)
                pause = True
            start = len(data)
            data += message.dwords[message.sent : message.sent + take]
            message.sent += take
            segments.append((start, len(data) - 1))
            finished = message.sent == message.send_length
            if not finished and not pause:
                self.open_segment = current
                return records, data, segments
            if finished:
                if message.abort:
                    records.append(record(0, ABORT))
                else:
                    self.sent_messages[current].append(message.dwords)
                self.current[current] = None
            else:
                records.append(record(0, PAUSE))
            position = len(data) - 1
            if position == capacity - 1:
                # The class of a position on the last data dword is ignored
                records.append(record(self.rng.randrange(CLASSES), position))
                self.open_segment = None
                return records, data, segments
            if self.stay and not pause and self.can_send(current):
                following = current
            else:
                following = self.pick(exclude=current if pause else None)
            if following is None or len(records) >= MAX_RECORDS - 4:
                # Nothing ready, or the directory is nearly full: close the flit with a pad
                records.append(record(self.rng.randrange(CLASSES), position))
                records.append(record(0, PAD))
                self.open_segment = None
                return records, data, segments
            records.append(record(following, position))
            current = following

    def next_flit(self):
        """Next payload flit, or None when nothing may be sent."""
        if not self.has_work() and self.open_segment is None:
            return None
        self._first_open = self.open_segment
        for capacity in range(PAYLOAD_DWORDS, PAYLOAD_DWORDS - 5, -1):
            snapshot = self._snapshot()
            result = self._fill(capacity)
            if result is None:
                self._restore(snapshot)
                return None
            records, data, segments = result
            padded = bool(records) and records[-1] & 63 == PAD
            # Pause splits add two records each where the directory is too short
            while len(records) <= MAX_RECORDS and last_data_dword(len(records)) + 1 > capacity and not padded:
                if not self._split(records, data, segments):
                    break
            room = last_data_dword(len(records)) + 1
            if len(records) <= MAX_RECORDS and (room == capacity or (padded and room > capacity)):
                self.seq = (self.seq + 1) % 1024
                return build_flit(records, data, self.seq)
            self._restore(snapshot)
        raise AssertionError("no legal flit layout")

    def _split(self, records, data, segments):
        """Split a segment of two or more dwords with a pause record (same class continues)."""
        for index, (first, last) in enumerate(segments):
            if last > first:
                cut = first
                # Records of segment `index` close it; its class is the class of the record
                # before (or the start/open class). Insert pause + position(cut, same class)
                # just before the record that closes segment `index`.
                position_count = 0
                insert_at = len(records)
                for r, value in enumerate(records):
                    code = value & 63
                    if code in (PAUSE, ABORT) or code <= 58:
                        if position_count == index:
                            insert_at = r
                            break
                    if code <= 58:
                        position_count += 1
                segment_class = self._segment_class(records, index)
                if segment_class is None:
                    continue
                records[insert_at:insert_at] = [record(0, PAUSE), record(segment_class, cut)]
                segments[index : index + 1] = [(first, cut), (cut + 1, last)]
                return True
        return False

    def _segment_class(self, records, index):
        if index == 0:
            if records and records[0] & 63 == START:
                return records[0] >> 6
            return self._first_open
        positions = [value for value in records if value & 63 <= 58]
        return positions[index - 1] >> 6


def random_message(rng, dwords):
    return [rng.getrandbits(32) for _ in range(dwords)]
