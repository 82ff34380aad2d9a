"""Payload flit decoder and message sources for the packer unit tests, from the specification."""

import math

FLIT_BYTES = 256
BEAT_BYTES = 32
PAYLOAD_BYTE = 6
PAYLOAD_DWORDS = 59
DIRECTORY_TOP_BYTE = 241
CRC_BYTE = 242
MAX_RECORDS = 15
MIN_DWORDS = 2
MAX_DWORDS = 128
CODE_PAUSE = 60
CODE_ABORT = 61
CODE_PAD = 62
CODE_START = 63
CODE_RESERVED = 59
MAGIC = 0xA5
PARITY_GROUP_BITS = 16


def group_parity(beat: int) -> int:
    """One even-parity bit per 16-bit group of a beat, group 0 in bit 0."""
    parity = 0
    for group in range(BEAT_BYTES * 8 // PARITY_GROUP_BITS):
        bits = (beat >> (PARITY_GROUP_BITS * group)) & ((1 << PARITY_GROUP_BITS) - 1)
        parity |= (bin(bits).count("1") & 1) << group
    return parity


class FramingError(AssertionError):
    """A flit that the receiver would treat as malformed (fatal)."""


class FlitDecoder:
    """Receiver side of the message framing rules, one open message per class."""

    def __init__(self, classes=4):
        self.classes = classes
        self.reset()
        self.flits = 0
        self.data_dwords = 0
        self.pads = 0
        self.record_total = 0
        self.starts = 0
        self.pauses = 0
        self.abort_records = 0
        self.splits = 0

    def reset(self):
        self.open_messages = [None] * self.classes
        self.open_segment = None
        self.delivered = [[] for _ in range(self.classes)]

    def session_end(self):
        # Partial messages are dropped, delivered ones stay
        self.open_messages = [None] * self.classes
        self.open_segment = None

    def _append(self, cls, dwords):
        message = self.open_messages[cls]
        if message is None:
            message = []
            self.open_messages[cls] = message
        message.extend(dwords)
        if len(message) > MAX_DWORDS:
            raise FramingError(f"class {cls} message grows past {MAX_DWORDS} dwords")

    def decode(self, flit: bytes):
        if len(flit) != FLIT_BYTES:
            raise FramingError("flit is not 256 bytes")
        header = flit[0] | (flit[1] << 8)
        seq = header & 0x3FF
        flit_type = (header >> 10) & 3
        count = header >> 12
        if seq != 0 or flit_type != 0:
            raise FramingError(f"header 0x{header:04x} is not a payload flit with seq 0")
        if any(flit[2:6]):
            raise FramingError("link control bytes are not zero")
        if any(flit[CRC_BYTE:]):
            raise FramingError("bytes 242-255 are not zero")
        directory_dwords = math.ceil(count / 4)
        last = PAYLOAD_DWORDS - 1 - directory_dwords
        records = [flit[DIRECTORY_TOP_BYTE - r] for r in range(count)]
        unused_low = PAYLOAD_BYTE + 4 * (last + 1)
        if any(flit[unused_low:DIRECTORY_TOP_BYTE - count + 1]):
            raise FramingError("directory bytes without a record are not zero")
        dwords = [
            int.from_bytes(flit[PAYLOAD_BYTE + 4 * d : PAYLOAD_BYTE + 4 * d + 4], "little")
            for d in range(last + 1)
        ]
        self.flits += 1
        self.record_total += count

        index = 0
        if count and records[0] & 63 == CODE_START:
            current = records[0] >> 6
            index = 1
            self.starts += 1
        elif self.open_segment is None:
            raise FramingError("flit with no open segment and no start record")
        else:
            current = self.open_segment

        q = 0
        padded = False
        while index < count:
            record = records[index]
            code = record & 63
            cls = record >> 6
            if code in (CODE_START, CODE_RESERVED):
                raise FramingError(f"record {index} has code {code} out of place")
            mode = "end"
            if code in (CODE_PAUSE, CODE_ABORT):
                mode = "pause" if code == CODE_PAUSE else "abort"
                self.pauses += code == CODE_PAUSE
                self.abort_records += code == CODE_ABORT
                index += 1
                if index >= count or records[index] & 63 > 58:
                    raise FramingError("pause or abort without a position record")
                record = records[index]
                code = record & 63
                cls = record >> 6
            if code == CODE_PAD:
                if index != count - 1:
                    raise FramingError("pad is not the last record")
                if index == 0 or records[index - 1] & 63 > 58 or current is None:
                    raise FramingError("pad does not follow a position record before the last dword")
                if any(dwords[q:]):
                    raise FramingError("pad dwords are not zero")
                padded = True
                self.pads += 1
                index += 1
                break
            position = code
            if not q <= position <= last:
                raise FramingError(f"position {position} outside {q}..{last}")
            if current is None:
                raise FramingError("position record with no current segment")
            self._append(current, dwords[q : position + 1])
            self.data_dwords += position + 1 - q
            if mode == "pause":
                pass
            elif mode == "abort":
                self.delivered[current].append(("abort", self.open_messages[current]))
                self.open_messages[current] = None
            else:
                message = self.open_messages[current]
                if not MIN_DWORDS <= len(message) <= MAX_DWORDS:
                    raise FramingError(f"class {current} message of {len(message)} dwords")
                self.delivered[current].append(("ok", message))
                self.open_messages[current] = None
            if mode == "pause" and position < last and cls == current and position + 1 == last:
                self.splits += 1
            q = position + 1
            current = cls if position < last else None
            index += 1

        if padded:
            self.open_segment = None
        elif q <= last:
            if current is None:
                raise FramingError("data after the last segment")
            self._append(current, dwords[q:])
            self.data_dwords += last + 1 - q
            self.open_segment = current
        else:
            self.open_segment = None


class Message:
    """One source message: its beats and what the receiver must see."""

    def __init__(self, cls, index, length, rng, fault=None):
        self.cls = cls
        self.index = index
        self.length = length
        self.fault = fault
        self.head_taken = False
        self.delivered = False
        words = max(1, math.ceil(length / 4))
        payload = [rng.getrandbits(32) for _ in range(words)]
        payload[0] = (MAGIC << 24) | (cls << 20) | (index & 0xFFFFF)
        if words > 1:
            payload[1] = length
        self.dwords = payload[: length // 4]
        data = b"".join(word.to_bytes(4, "little") for word in payload)
        beats = max(1, math.ceil(length / BEAT_BYTES))
        self.beats = []
        for beat in range(beats):
            chunk = data[beat * BEAT_BYTES : (beat + 1) * BEAT_BYTES]
            chunk = chunk + bytes(BEAT_BYTES - len(chunk))
            kept = min(BEAT_BYTES, length - beat * BEAT_BYTES)
            keep = (1 << kept) - 1
            self.beats.append([int.from_bytes(chunk, "little"), keep, beat == beats - 1])
        if length < 8:
            self.outcome = "drop"
        elif length > 512:
            self.outcome = "abort"
        else:
            self.outcome = "ok"
        if fault == "middle_keep":
            self.beats[len(self.beats) // 2 - 1 if len(self.beats) > 2 else 0][1] = 0xFFFF0FFF
            self.outcome = "abort"
        elif fault == "last_keep":
            self.beats[-1][1] = 0x00FF00FF if len(self.beats) > 1 else 0xF0F0F0FF
            self.outcome = "abort"


def message_id(dwords):
    """Class and index carried in a message's first dword."""
    if not dwords or dwords[0] >> 24 != MAGIC:
        return None
    return (dwords[0] >> 20) & 0xF, dwords[0] & 0xFFFFF
