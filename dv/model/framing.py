"""Record directory: the receiver's decoding rules and a random legal encoder."""

import random
from dataclasses import dataclass

PAYLOAD_DWORDS = 59
MAX_RECORDS = 15
MIN_MESSAGE_DWORDS = 2
MAX_MESSAGE_DWORDS = 128

CODE_RESERVED = 59
CODE_PAUSE = 60
CODE_ABORT = 61
CODE_PAD = 62
CODE_START = 63

# Fatal causes, named as in FATAL_CAUSE
BAD_LENGTH = "bad_length"
MALFORMED = "malformed"
NO_MESSAGE = "no_message"


def last_data_dword(records):
    return PAYLOAD_DWORDS - 1 - (records + 3) // 4


@dataclass(frozen=True)
class Record:
    msg_class: int
    code: int

    @property
    def byte(self):
        return ((self.msg_class & 3) << 6) | (self.code & 0x3F)

    @classmethod
    def from_byte(cls, value):
        return cls(msg_class=(value >> 6) & 3, code=value & 0x3F)

    def __repr__(self):
        names = {
            CODE_RESERVED: "reserved",
            CODE_PAUSE: "pause",
            CODE_ABORT: "abort",
            CODE_PAD: "pad",
            CODE_START: "start",
        }
        name = names.get(self.code, f"pos{self.code}")
        return f"{name}({self.msg_class})"


def start(msg_class):
    return Record(msg_class, CODE_START)


def position(dword, msg_class=0):
    return Record(msg_class, dword)


PAUSE = Record(0, CODE_PAUSE)
ABORT = Record(0, CODE_ABORT)
PAD = Record(0, CODE_PAD)


def place_directory(records, data_dwords):
    """Payload dwords of a flit: data from dword 0, record r at flit byte 241 - r."""
    payload = list(data_dwords) + [0] * (PAYLOAD_DWORDS - len(data_dwords))
    directory = bytearray(16)
    for index, record in enumerate(records):
        directory[15 - index] = record.byte
    # flit bytes 226..241 are payload dwords 55..58
    for index in range(4):
        word = int.from_bytes(directory[4 * index : 4 * index + 4], "little")
        if word:
            payload[55 + index] |= word
    return payload


def read_directory(payload, count):
    """Records of a flit from its 59 payload dwords."""
    directory = bytearray()
    for index in range(55, 59):
        directory += payload[index].to_bytes(4, "little")
    return [Record.from_byte(directory[15 - index]) for index in range(count)]


class DecodeError(Exception):
    """A decoding rule was broken. `cause` names the fatal cause."""

    def __init__(self, cause, message, committed=()):
        super().__init__(f"{cause}: {message}")
        self.cause = cause
        self.committed = list(committed)


class FlitDecoder:
    """Receiver state across the payload flits released in order."""

    def __init__(self):
        self.messages = [None] * 4
        self.open_segment = None
        self.failed = None

    def _append(self, msg_class, dwords, committed):
        if self.messages[msg_class] is None:
            self.messages[msg_class] = []
        self.messages[msg_class].extend(dwords)
        if len(self.messages[msg_class]) > MAX_MESSAGE_DWORDS:
            raise DecodeError(BAD_LENGTH, f"class {msg_class} message past 128 dwords", committed)

    def decode(self, records, payload):
        """Decode one flit. Returns [(class, dwords)] committed, in order.

        Raises DecodeError. After an error every open message is discarded
        and the decoder stays failed.
        """
        if self.failed:
            raise DecodeError(self.failed, "decoder already failed")
        try:
            return self._decode(records, payload)
        except DecodeError as error:
            self.failed = error.cause
            self.messages = [None] * 4
            self.open_segment = None
            raise

    def _decode(self, records, payload):
        committed = []
        count = len(records)
        if count > MAX_RECORDS:
            raise DecodeError(MALFORMED, "more than 15 records")
        last = last_data_dword(count)
        index = 0
        if count and records[0].code == CODE_START:
            current = records[0].msg_class
            index = 1
        elif self.open_segment is None:
            raise DecodeError(NO_MESSAGE, "no open segment and no start record")
        else:
            current = self.open_segment
        self.open_segment = None

        first_unused = 0
        modifier = None
        previous_was_position = False
        padded = False
        while index < count:
            record = records[index]
            code = record.code
            if code == CODE_START:
                raise DecodeError(MALFORMED, "start record not first", committed)
            if code == CODE_RESERVED:
                raise DecodeError(MALFORMED, "reserved code", committed)
            if code in (CODE_PAUSE, CODE_ABORT):
                if modifier is not None:
                    raise DecodeError(MALFORMED, "pause or abort not followed by a position", committed)
                modifier = code
                previous_was_position = False
                index += 1
                continue
            if code == CODE_PAD:
                if modifier is not None:
                    raise DecodeError(MALFORMED, "pause or abort followed by a pad", committed)
                if index != count - 1:
                    raise DecodeError(MALFORMED, "pad not last", committed)
                if not previous_was_position or first_unused > last:
                    raise DecodeError(MALFORMED, "pad not after a position below the last dword", committed)
                for dword in payload[first_unused : last + 1]:
                    if dword:
                        pass
                padded = True
                first_unused = last + 1
                index += 1
                break
            # position record
            if current is None or not first_unused <= code <= last:
                raise DecodeError(MALFORMED, f"position {code} out of order or beyond {last}", committed)
            self._append(current, payload[first_unused : code + 1], committed)
            message = self.messages[current]
            if modifier == CODE_PAUSE:
                pass
            elif modifier == CODE_ABORT:
                self.messages[current] = None
            else:
                if len(message) < MIN_MESSAGE_DWORDS:
                    raise DecodeError(BAD_LENGTH, f"class {current} message of {len(message)} dwords", committed)
                committed.append((current, list(message)))
                self.messages[current] = None
            modifier = None
            previous_was_position = True
            first_unused = code + 1
            current = record.msg_class if code < last else None
            index += 1
        if modifier is not None:
            raise DecodeError(MALFORMED, "pause or abort is the last record", committed)
        if not padded and first_unused <= last:
            self._append(current, payload[first_unused : last + 1], committed)
            self.open_segment = current
        return committed


class _DeadEnd(Exception):
    pass


class FramingEncoder:
    """Random legal packer: builds payload flits that the decoding rules accept.

    Messages are queued per class with `offer`. `next_flit` returns
    (records, payload_dwords) or None when the data queued so far cannot
    complete a flit. `ended` and `aborted` list, per class, the messages in
    the order the flits closed them.
    """

    def __init__(self, rng=None, pause_rate=0.1, switch_rate=0.1, pad_rate=0.05):
        self.rng = rng or random.Random(1)
        self.pause_rate = pause_rate
        self.switch_rate = switch_rate
        self.pad_rate = pad_rate
        self.queues = [[] for _ in range(4)]
        # per class: index of current message and dwords of it already sent
        self.head = [0] * 4
        self.sent = [0] * 4
        self.open_class = None
        self.ended = [[] for _ in range(4)]
        self.aborted = [[] for _ in range(4)]

    def offer(self, msg_class, dwords, abort_after=None):
        """Queue a message. With abort_after=k it is aborted after k dwords."""
        self.queues[msg_class].append((dwords, abort_after))

    def _remaining(self, state, msg_class):
        head, sent = state["head"][msg_class], state["sent"][msg_class]
        if head >= len(self.queues[msg_class]):
            return 0, False
        dwords, abort_after = self.queues[msg_class][head]
        if abort_after is not None:
            return abort_after - sent, True
        return len(dwords) - sent, False

    def _has_data(self, state, msg_class):
        return self._remaining(state, msg_class)[0] > 0

    def _take(self, state, msg_class, count):
        head, sent = state["head"][msg_class], state["sent"][msg_class]
        dwords = self.queues[msg_class][head][0]
        state["sent"][msg_class] = sent + count
        return dwords[sent : sent + count]

    def _close(self, state, msg_class, result):
        head = state["head"][msg_class]
        state["closed"].append((msg_class, head, result))
        state["head"][msg_class] = head + 1
        state["sent"][msg_class] = 0

    def next_flit(self, force_pad=False, conservative=False):
        for attempt in range(20):
            state = {
                "head": list(self.head),
                "sent": list(self.sent),
                "closed": [],
            }
            try:
                result = self._build(state, force_pad, conservative or attempt >= 10)
            except _DeadEnd:
                continue
            if result is None:
                return None
            records, data, open_class = result
            self.head = state["head"]
            self.sent = state["sent"]
            self.open_class = open_class
            for msg_class, head, kind in state["closed"]:
                message = self.queues[msg_class][head][0]
                if kind == "end":
                    self.ended[msg_class].append(message)
                else:
                    self.aborted[msg_class].append(message)
            return records, place_directory(records, data)
        return None

    def _pick_class(self, state, exclude=None, conservative=False):
        ready = [c for c in range(4) if self._has_data(state, c) and c != exclude]
        if not ready:
            return None
        if conservative:
            ready.sort(key=lambda c: self._remaining(state, c)[0] == 1)
            return ready[0]
        return self.rng.choice(ready)

    def _build(self, state, force_pad, conservative):
        rng = self.rng
        records = []
        data = []
        pause_rate = 0.0 if conservative else self.pause_rate

        # first segment
        current = self.open_class
        if current is not None and self._has_data(state, current):
            if not conservative and rng.random() < self.switch_rate:
                other = self._pick_class(state, exclude=current)
                if other is not None:
                    current = other
                    records.append(start(current))
        else:
            # paused messages resume with a start record of their own class
            paused = [c for c in range(4) if state["sent"][c] and self._has_data(state, c)]
            if paused and rng.random() < 0.7:
                current = rng.choice(paused)
            else:
                current = self._pick_class(state, conservative=conservative)
            if current is None:
                return None
            records.append(start(current))

        while True:
            remaining, aborting = self._remaining(state, current)
            if remaining <= 0:
                raise _DeadEnd()
            first = len(data)
            count = len(records)
            room_open = last_data_dword(count) - first + 1
            end_count = count + 1 + (1 if aborting else 0)
            last_end = last_data_dword(end_count)
            end_fits = end_count <= MAX_RECORDS and first + remaining - 1 <= last_end
            pause_last = last_data_dword(count + 2)
            pause_room = pause_last - first + 1
            can_pause = count + 2 <= MAX_RECORDS and remaining >= 2 and pause_room >= 1

            if end_fits and not (can_pause and rng.random() < pause_rate):
                data += self._take(state, current, remaining)
                if aborting:
                    records.append(ABORT)
                self._close(state, current, "abort" if aborting else "end")
                closing_record_index = len(records)
                records.append(position(len(data) - 1))
                closed_at = len(data) - 1
                last_now = last_end
            elif remaining > room_open and not (can_pause and rng.random() < pause_rate):
                data += self._take(state, current, room_open)
                return records, data, current
            elif can_pause:
                take = rng.randint(1, min(remaining - 1, pause_room))
                if conservative or remaining <= room_open:
                    take = min(remaining - 1, pause_room)
                data += self._take(state, current, take)
                records.append(PAUSE)
                closing_record_index = len(records)
                records.append(position(len(data) - 1))
                closed_at = len(data) - 1
                last_now = pause_last
            else:
                raise _DeadEnd()

            if closed_at == last_now:
                return records, data, None

            # what follows the closed segment
            pad_possible = len(records) + 1 <= MAX_RECORDS and closed_at < last_data_dword(
                len(records) + 1
            )
            following = None
            if not (force_pad and pad_possible):
                following = self._pick_class(state, conservative=conservative)
            if following is None or (pad_possible and rng.random() < self.pad_rate):
                if not pad_possible:
                    raise _DeadEnd()
                records.append(PAD)
                return records, data, None
            if len(records) >= MAX_RECORDS:
                raise _DeadEnd()
            records[closing_record_index] = position(closed_at, following)
            current = following


@dataclass
class FlitSegments:
    """Segments of one payload flit in order, as (class, first dword, last dword, close) with close
    "end", "pause", "abort" or "open" (left open into the next payload flit)."""

    start: int | None
    segments: list
    pad: bool


def flit_segments(records, open_class):
    """Split a payload flit that the decoding rules accept into its segments. `open_class` is the
    class of the segment left open by the previous payload flit, or None."""
    count = len(records)
    last = last_data_dword(count)
    index = 0
    start_class = None
    current = open_class
    if count and records[0].code == CODE_START:
        start_class = current = records[0].msg_class
        index = 1
    segments = []
    first = 0
    modifier = None
    pad = False
    for record in records[index:]:
        if record.code in (CODE_PAUSE, CODE_ABORT):
            modifier = record.code
            continue
        if record.code == CODE_PAD:
            pad = True
            break
        close = {CODE_PAUSE: "pause", CODE_ABORT: "abort"}.get(modifier, "end")
        segments.append((current, first, record.code, close))
        modifier = None
        first = record.code + 1
        current = record.msg_class if record.code < last else None
    if not pad and first <= last:
        segments.append((current, first, last, "open"))
    return FlitSegments(start_class, segments, pad)
