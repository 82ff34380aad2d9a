"""Reference pieces for the sequencer tests: CRC-64/XZ, flit fields and the neighbour models."""

from collections import deque

BEAT_BYTES = 32
FLIT_BEATS = 8
FLIT_BYTES = 256
CRC_BYTE = 242
FEC_BYTE = 250
SEQ_SPACE = 1024
RETRY_DEPTH = 64
BLOCK_PERIOD = 1025

FLIT_PAYLOAD = 0
FLIT_IDLE = 1
FLIT_CONTROL = 2

MODE_OFF = 0
MODE_FILLER = 1
MODE_CONTROL = 2
MODE_FLITS = 3

WIDTH_X1 = 1
WIDTH_X2 = 2
WIDTH_X4 = 3
PACE = {WIDTH_X4: 1, WIDTH_X2: 2, WIDTH_X1: 4}

# um_events_t: flit_sent sits above 15 one-bit fields, the 7-bit discard count and 3 more bits
FLIT_SENT_BIT = 25

# CRC-64/XZ from its published parameters: ECMA-182 polynomial, reflected in and out,
# initial value and final XOR all ones
CRC64_POLY = 0x42F0E1EBA9EA3693
CRC64_MASK = (1 << 64) - 1
CRC64_REFLECTED = int(f"{CRC64_POLY:064b}"[::-1], 2)


def crc64_xz(data: bytes) -> int:
    crc = CRC64_MASK
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ CRC64_REFLECTED if crc & 1 else crc >> 1
    return crc ^ CRC64_MASK


# The packer sends one parity bit with every 16-bit group of a beat
PARITY_GROUP_BITS = 16


def group_parity(beat: int) -> int:
    parity = 0
    for group in range(BEAT_BYTES * 8 // PARITY_GROUP_BITS):
        bits = (beat >> (PARITY_GROUP_BITS * group)) & ((1 << PARITY_GROUP_BITS) - 1)
        parity |= (bin(bits).count("1") & 1) << group
    return parity


# The sequencer hands each new flit's CRC to the retry buffer three cycles after its last beat
CRC_DELAY = 3


def with_stored_crc(beats: list[int]) -> tuple[list[int], int]:
    """A written flit as its retry slot keeps it: the CRC over bytes 0-241, link control zero,
    in bytes 242-249."""
    flit = bytearray(join_beats(beats))
    crc = crc64_xz(bytes(flit[:CRC_BYTE]))
    flit[CRC_BYTE:FEC_BYTE] = crc.to_bytes(8, "little")
    return split_beats(bytes(flit)), crc


def split_beats(flit: bytes) -> list[int]:
    return [int.from_bytes(flit[b * BEAT_BYTES : (b + 1) * BEAT_BYTES], "little") for b in range(FLIT_BEATS)]


def join_beats(beats: list[int]) -> bytes:
    return b"".join(beat.to_bytes(BEAT_BYTES, "little") for beat in beats)


def header_fields(flit: bytes):
    value = flit[0] | flit[1] << 8
    return value & 0x3FF, (value >> 10) & 3, value >> 12


def link_ctrl_value(kind: int, seq: int, grant: int) -> int:
    return kind | seq << 2 | grant << 12


def packer_flit(rng) -> bytes:
    """A payload flit as the packer hands it over: seq 0, zero link control and tail."""
    records = rng.randrange(16)
    header = records << 12 | FLIT_PAYLOAD << 10
    body = bytes(rng.getrandbits(8) for _ in range(CRC_BYTE - 6))
    return header.to_bytes(2, "little") + bytes(4) + body + bytes(FLIT_BYTES - CRC_BYTE)


def with_seq(flit: bytes, seq: int) -> bytes:
    value = (flit[0] | flit[1] << 8) & ~0x3FF | seq
    return value.to_bytes(2, "little") + flit[2:]


class Distributor:
    """Lane distributor pull pattern: whole flits in slots, one block every 1,025 cycles."""

    def __init__(self, offset: int):
        self.offset = offset
        self.takes = deque()
        self.slot_mode = None

    def slot_start(self, cycle: int, width: int) -> bool:
        """A slot can start in this cycle, when no flit is still being taken."""
        position = (cycle - self.offset) % BLOCK_PERIOD
        return position >= 1 and (position - 1) % (FLIT_BEATS * PACE.get(width, 4)) == 0

    def ready(self, cycle: int, mode: int, width: int) -> bool:
        if self.takes:
            return self.takes[0] == cycle
        pace = PACE.get(width, 4)
        if self.slot_start(cycle, width) and mode in (MODE_CONTROL, MODE_FLITS):
            self.slot_mode = mode
            self.takes.extend(cycle + beat * pace for beat in range(FLIT_BEATS))
            return True
        return False

    def took(self):
        self.takes.popleft()


class ReplaySide:
    """Retry buffer and replay controller as seen through um_retry_if."""

    def __init__(self, rng, bubble_rate=0.0, ack_rate=0.3, offer_rate=0.02, bubble_spacing=0):
        self.rng = rng
        self.bubble_rate = bubble_rate
        self.bubble_spacing = bubble_spacing
        self.last_bubble = -bubble_spacing
        self.ack_rate = ack_rate
        self.offer_rate = offer_rate
        self.retire_rate = 0.01
        self.ack_hold = 0
        self.reset()

    def reset(self):
        self.next_seq = 0
        self.oldest = 0
        self.store = {}
        self.offers = deque()
        self.stream = deque()
        self.pending_streams = deque()
        self.writing = None
        self.advance = False
        self.bubble_used = False

    def outstanding(self):
        return (self.next_seq - self.oldest) % SEQ_SPACE

    def full(self):
        return self.outstanding() == RETRY_DEPTH

    def step(self):
        """Changes made at the start of a cycle: N advance, ACKs, offers."""
        if self.advance:
            self.next_seq = (self.next_seq + 1) % SEQ_SPACE
            self.advance = False
        rng = self.rng
        if self.ack_hold:
            self.ack_hold -= 1
        elif self.outstanding() and rng.random() < self.ack_rate:
            step = rng.randrange(1, min(4, self.outstanding()) + 1)
            self.oldest = (self.oldest + step) % SEQ_SPACE
            live = [s for s in self.offers if (s - self.oldest) % SEQ_SPACE < self.outstanding()]
            self.offers = deque(live)
        if self.outstanding() and rng.random() < self.offer_rate:
            start = (self.oldest + rng.randrange(self.outstanding())) % SEQ_SPACE
            if rng.random() < 0.5:
                # go-back: replace the queue with start .. N-1
                count = (self.next_seq - start) % SEQ_SPACE
                self.offers = deque((start + i) % SEQ_SPACE for i in range(count))
            elif start not in self.offers:
                self.offers.append(start)
        if self.offers and rng.random() < self.retire_rate:
            # an ACK or NAK retires the offer under the sequencer
            self.offers.popleft()

    def beat(self, cycle):
        """Replay beat presented in this cycle, or None."""
        if not self.stream:
            return None
        spaced = cycle - self.last_bubble >= self.bubble_spacing
        if self.bubble_rate and spaced and not self.bubble_used and self.stream[0][0] > 0:
            if self.rng.random() < self.bubble_rate:
                self.bubble_used = True
                self.last_bubble = cycle
                return None
        return self.stream[0]

    def beat_taken(self):
        self.stream.popleft()
        if not self.stream and self.pending_streams:
            self.stream = self.pending_streams.popleft()
            self.bubble_used = False

    def start(self, seq):
        beats = deque(enumerate(self.store[seq]))
        if self.stream:
            self.pending_streams.append(beats)
        else:
            self.stream = beats
            self.bubble_used = False
