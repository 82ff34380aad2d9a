"""Lane striping, scrambler keystream, alignment blocks and block lock."""

from dataclasses import dataclass
from functools import lru_cache

from .crc import crc8_block

FLIT_BYTES = 256
BLOCK_PERIOD = 1025
WORDS_PER_PERIOD = 1024
BLOCK_MARKER = 0xC53A9E
SEED_BASE = 0x15A3C6B
MASK64 = (1 << 64) - 1


def stripe(flit, width):
    """Lane words of one flit: byte k to active slot k mod width, first byte in bits 7:0."""
    words_per_lane = FLIT_BYTES // (8 * width)
    lanes = []
    for slot in range(width):
        lane_bytes = bytes(flit[slot::width])
        lanes.append(
            [int.from_bytes(lane_bytes[8 * w : 8 * w + 8], "little") for w in range(words_per_lane)]
        )
    return lanes


def unstripe(lanes):
    """Inverse of stripe: lanes[slot] is the list of words of active slot `slot`."""
    width = len(lanes)
    flit = bytearray(FLIT_BYTES)
    for slot, words in enumerate(lanes):
        lane_bytes = b"".join(word.to_bytes(8, "little") for word in words)
        flit[slot::width] = lane_bytes
    return bytes(flit)


def lane_byte_to_flit_byte(slot, lane_byte, width):
    return lane_byte * width + slot


@lru_cache(maxsize=8)
def keystream_words(lane_number, words=WORDS_PER_PERIOD):
    """Keystream of lane `lane_number` for the words after a block, one int per word."""
    seed = SEED_BASE ^ (lane_number << 22)
    bits = [(seed >> index) & 1 for index in range(25)]
    total = 64 * words
    while len(bits) < total:
        n = len(bits) - 25
        bits.append(bits[n + 12] ^ bits[n + 5] ^ bits[n + 1] ^ bits[n])
    result = []
    for word in range(words):
        value = 0
        base = 64 * word
        for bit in range(64):
            if bits[base + bit]:
                value |= 1 << bit
        result.append(value)
    return tuple(result)


@dataclass
class AlignBlock:
    lane: int = 0
    state: int = 0
    ready: int = 0
    lane_good: int = 0
    expected_seq: int = 0
    session: int = 0
    reserved: int = 0

    def encode(self):
        value = (
            BLOCK_MARKER
            | (self.lane & 3) << 24
            | (self.state & 7) << 26
            | (self.ready & 1) << 29
            | (self.lane_good & 0xF) << 30
            | (self.expected_seq & 0x3FF) << 34
            | (self.session & 1) << 44
            | (self.reserved & 0x7FF) << 45
        )
        return value | crc8_block(value) << 56

    @staticmethod
    def valid(word):
        return (word & 0xFFFFFF) == BLOCK_MARKER and (word >> 56) == crc8_block(
            word & ((1 << 56) - 1)
        )

    @classmethod
    def decode(cls, word):
        return cls(
            lane=(word >> 24) & 3,
            state=(word >> 26) & 7,
            ready=(word >> 29) & 1,
            lane_good=(word >> 30) & 0xF,
            expected_seq=(word >> 34) & 0x3FF,
            session=(word >> 44) & 1,
            reserved=(word >> 45) & 0x7FF,
        )


class BlockLock:
    """One receive lane: search, lock on a second block 1,025 words later, count misses."""

    def __init__(self, miss_limit=4):
        self.miss_limit = miss_limit
        self.locked = False
        self.lane_number = None
        self.candidates = {}
        self.position = 0  # words since the last block, valid while locked
        self.misses = 0
        self.block_errors = 0
        self.word_count = 0

    def push(self, word):
        """Feed one word. Returns ('block', AlignBlock), ('data', index, word) or None."""
        self.word_count += 1
        if not self.locked:
            if AlignBlock.valid(word):
                lane = AlignBlock.decode(word).lane
                seen = self.candidates.get(self.word_count)
                self.candidates = {
                    key: value
                    for key, value in self.candidates.items()
                    if key > self.word_count
                }
                if seen is not None and seen == lane:
                    self.locked = True
                    self.lane_number = lane
                    self.position = 0
                    self.misses = 0
                    return ("block", AlignBlock.decode(word))
                self.candidates[self.word_count + BLOCK_PERIOD] = lane
            return None
        if self.position == WORDS_PER_PERIOD:
            self.position = 0
            if AlignBlock.valid(word):
                self.misses = 0
                return ("block", AlignBlock.decode(word))
            self.misses += 1
            self.block_errors += 1
            if self.misses >= self.miss_limit:
                self.locked = False
                self.candidates = {}
            return ("miss",)
        index = self.position
        self.position += 1
        return ("data", index, word ^ keystream_words(self.lane_number)[index])

    def drop(self):
        self.locked = False
        self.candidates = {}


class LaneTransmitter:
    """Reference lane stream: a block every 1,025th word, scrambled flits or filler between."""

    def __init__(self, width=4, active=None, block=None):
        self.width = width
        self.active = list(active) if active is not None else list(range(width))
        self.block = block or AlignBlock()
        self.position = WORDS_PER_PERIOD  # next word is a block
        self.pending = []

    def words(self, flits):
        """Yield per-cycle tuples of four lane words for the given flits, then stop."""
        queue = list(flits)
        words_per_flit = FLIT_BYTES // (8 * self.width)
        current = None
        offset = 0
        while queue or current is not None:
            if self.position == WORDS_PER_PERIOD:
                self.position = 0
                cycle = []
                for lane in range(4):
                    block = AlignBlock(**{**self.block.__dict__, "lane": lane})
                    cycle.append(block.encode())
                yield tuple(cycle)
                continue
            if current is None:
                current = stripe(queue.pop(0), self.width)
                offset = 0
            cycle = [0, 0, 0, 0]
            for lane in range(4):
                keystream = keystream_words(lane)[self.position]
                if lane in self.active:
                    slot = self.active.index(lane)
                    cycle[lane] = current[slot][offset] ^ keystream
                else:
                    cycle[lane] = keystream
            offset += 1
            self.position += 1
            if offset == words_per_flit:
                current = None
            yield tuple(cycle)


class Deframer:
    """Transmit-side monitor: block lock per lane, descramble, unstripe into flits.

    Feed one cycle at a time with the four lane words, the idle mask and
    optional per-lane error masks. A slot starts on the lanes that were on in
    the cycle before its first word, since the transmitter's lanes act on the
    lane set of that cycle, and it keeps those lanes and its width to its last
    word, whatever the other lanes do. Complete flits come back as
    ('flit', clean, errors, lanes) with the error pattern in flit byte order.
    A slot that carried more than filler and whose lanes stop delivering
    before its last word comes back as ('cut', lanes, words, words_per_flit,
    stopped, header, since), with the words that every slot lane delivered,
    the lanes that stopped, the 16-bit header (None when a lane that carries
    it stopped at the first word) and the cycles since the slot's first word.
    A slot whose lanes are partly switched off in its first cycle is collected
    on the lanes that go on, and it is reported as cut when that slot ends.
    """

    def __init__(self, miss_limit=4):
        self.locks = [BlockLock(miss_limit) for _ in range(4)]
        self.blocks = [None] * 4
        self.collect = None
        self.errors = None
        self.active = None
        self.delivering = None
        self.lost = ()
        self.first_index = None
        self.words_per_flit = None
        self.lanes_before = ()
        self.flits_out = 0

    def push(self, words, idle_mask, error_masks=(0, 0, 0, 0)):
        """Returns a list of events: ('block', lane, AlignBlock), ('flit', clean, errors, lanes),
        ('cut', ...) and ('filler',)."""
        events = []
        data = {}
        for lane in range(4):
            if idle_mask >> lane & 1:
                self.locks[lane].drop()
                continue
            result = self.locks[lane].push(words[lane])
            if result is None:
                continue
            if result[0] == "block":
                self.blocks[lane] = result[1]
                events.append(("block", lane, result[1]))
            elif result[0] == "data":
                data[lane] = (result[1], result[2], error_masks[lane])

        if self.collect is not None:
            self._continue(data, events)
        else:
            self._start(data, idle_mask, events)
        self.lanes_before = tuple(lane for lane in range(4) if not idle_mask >> lane & 1)
        return events

    def _start(self, data, idle_mask, events):
        active = self.lanes_before
        width = len(active)
        if width not in (1, 2, 4):
            return

        # A slot lane switched off in the slot's first cycle leaves the rest on the others. A lane that
        # is on but delivers no word (not locked here) starts no slot.
        delivering = tuple(lane for lane in active if lane in data)
        lost = tuple(lane for lane in active if lane not in data)
        if not delivering or any(not idle_mask >> lane & 1 for lane in lost):
            return
        index = data[delivering[0]][0]
        words_per_flit = FLIT_BYTES // (8 * width)
        if index % words_per_flit or any(data[lane][0] != index for lane in delivering):
            return

        self.collect = [[] for _ in active]
        self.errors = [[] for _ in active]
        self.active = active
        self.delivering = delivering
        self.lost = lost
        self.first_index = index
        self.words_per_flit = words_per_flit
        self._append(data, events)

    def _continue(self, data, events):
        index = self.first_index + self._collected()
        stopped = tuple(lane for lane in self.delivering if lane not in data or data[lane][0] != index)
        if not stopped:
            self._append(data, events)
            return

        # lanes of the slot stopped short: report it unless it was filler
        self._report_cut(self.lost + stopped, self._collected(), events)
        self.collect = None

    def _collected(self):
        return len(self.collect[self.active.index(self.delivering[0])])

    def _report_cut(self, stopped, since, events):
        if any(any(words) for words in self.collect):
            words = 0 if self.lost else len(self.collect[0])
            stopped = tuple(lane for lane in self.active if lane in stopped)
            events.append(("cut", self.active, words, self.words_per_flit, stopped, self.header(), since))

    def _append(self, data, events):
        for slot, lane in enumerate(self.active):
            if lane in self.delivering:
                self.collect[slot].append(data[lane][1])
                self.errors[slot].append(data[lane][2])
        if self._collected() < self.words_per_flit:
            return
        if self.lost:
            self._report_cut(self.lost, self.words_per_flit - 1, events)
            self.collect = None
            return
        clean = unstripe(self.collect)
        pattern = unstripe(self.errors)
        self.collect = None
        if any(clean):
            self.flits_out += 1
            events.append(("flit", clean, pattern, self.active))
        else:
            events.append(("filler",))

    def header(self):
        """The 16-bit header of the slot being collected, from its first word on each lane, or None when
        a lane that carries a header byte delivered no word."""
        width = len(self.collect)
        value = 0
        for byte in (0, 1):
            words = self.collect[byte % width]
            if not words:
                return None
            lane_byte = byte // width
            value |= (words[lane_byte // 8] >> (8 * (lane_byte % 8)) & 0xFF) << (8 * byte)
        return value
