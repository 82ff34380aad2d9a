"""Lane format model from the specification: FEC, striping, scrambler, alignment blocks."""

import functools

import galois
import numpy as np
import reedsolo

BLOCK_PERIOD = 1025
WORDS_PER_PERIOD = BLOCK_PERIOD - 1
LANES = 4
FLIT_BYTES = 256
BEAT_BYTES = 32
BEATS = FLIT_BYTES // BEAT_BYTES
MARKER = 0xC53A9E
SEED_BASE = 0x15A3C6B
WORD_MASK = (1 << 64) - 1

# Width codes of lane_map_t and the number of lanes
WIDTH_NONE, WIDTH_X1, WIDTH_X2, WIDTH_X4 = 0, 1, 2, 3
LANE_COUNT = {WIDTH_X1: 1, WIDTH_X2: 2, WIDTH_X4: 4}
CODE_OF_COUNT = {1: WIDTH_X1, 2: WIDTH_X2, 4: WIDTH_X4}

# Check symbol positions, (degree 1, degree 0) per codeword
CHECK_POSITIONS = {0: (252, 255), 1: (250, 253), 2: (251, 254)}

_RS = reedsolo.RSCodec(2, fcr=0, prim=0x11D, generator=2, c_exp=8)


def words_per_flit(lanes):
    return FLIT_BYTES // (8 * lanes)


def crc8(value, bits=56):
    """CRC-8, polynomial 0x07, initial zero, most significant bit first, no reflection."""
    crc = 0
    for i in reversed(range(bits)):
        feedback = ((crc >> 7) & 1) ^ ((value >> i) & 1)
        crc = (crc << 1) & 0xFF
        if feedback:
            crc ^= 0x07
    return crc


def block_word(lane, param):
    """Alignment block of lane number `lane` carrying the 30-bit parameter block (bits 55:26)."""
    # the eleven reserved bits (55:45) are sent as zero
    body = MARKER | ((lane & 3) << 24) | ((param & ((1 << 19) - 1)) << 26)
    return body | (crc8(body) << 56)


def parse_block(word):
    """(lane, param) of a block with a correct marker and CRC-8, otherwise None."""
    if word & 0xFFFFFF != MARKER:
        return None
    if crc8(word & ((1 << 56) - 1)) != (word >> 56) & 0xFF:
        return None
    return (word >> 24) & 3, (word >> 26) & ((1 << 30) - 1)


@functools.lru_cache(maxsize=None)
def keystream(lane):
    """The 1,024 keystream words of a lane number, word w XORed onto the w-th word after a block."""
    seed = SEED_BASE ^ (lane << 22)
    total = 64 * WORDS_PER_PERIOD
    bits = bytearray(total)
    for i in range(25):
        bits[i] = (seed >> i) & 1
    for n in range(25, total):
        bits[n] = bits[n - 13] ^ bits[n - 20] ^ bits[n - 24] ^ bits[n - 25]
    words = []
    for w in range(WORDS_PER_PERIOD):
        chunk = bits[64 * w : 64 * w + 64]
        words.append(int.from_bytes(np.packbits(np.frombuffer(bytes(chunk), np.uint8), bitorder="little").tobytes(), "little"))
    return tuple(words)


def fec_encode(flit):
    """Flit with its six check bytes filled in by reedsolo, codeword c = bytes k with k mod 3 = c."""
    out = bytearray(flit)
    for c in range(3):
        positions = list(range(c, FLIT_BYTES, 3))
        message = bytes(out[k] for k in positions[:-2])
        parity = _RS.encode(message)[-2:]
        out[positions[-2]] = parity[0]
        out[positions[-1]] = parity[1]
    return bytes(out)


def check_codewords(flits):
    """Syndromes at alpha^0 and alpha^1 of every codeword of every flit, computed with galois."""
    # pure Python arithmetic: numba cannot compile under the assertion rewriting of the test runner
    field = galois.GF(2**8, irreducible_poly=0x11D, primitive_element=2, compile="python-calculate")
    alpha = field(2)
    bad = []
    data = np.frombuffer(b"".join(flits), dtype=np.uint8).reshape(len(flits), FLIT_BYTES)
    for c in range(3):
        positions = list(range(c, FLIT_BYTES, 3))
        codewords = field(data[:, positions])
        degrees = np.arange(len(positions) - 1, -1, -1)
        powers = np.stack([alpha ** 0 * field.Ones(len(positions)), alpha ** degrees], axis=1)
        syndromes = codewords @ field(powers)
        for index in np.nonzero(np.any(syndromes != 0, axis=1))[0]:
            bad.append((int(index), c))
    return bad


def stripe(flit, lanes):
    """Words of each active slot: flit byte k to slot k mod W, packed in order, first byte low."""
    slots = []
    for s in range(lanes):
        lane_bytes = flit[s::lanes]
        slots.append([int.from_bytes(lane_bytes[8 * w : 8 * w + 8], "little") for w in range(len(lane_bytes) // 8)])
    return slots


def unstripe(slot_words, lanes):
    flit = bytearray(FLIT_BYTES)
    for s in range(lanes):
        lane_bytes = b"".join(word.to_bytes(8, "little") for word in slot_words[s])
        flit[s::lanes] = lane_bytes
    return bytes(flit)


def beats_of(flit):
    return [int.from_bytes(flit[BEAT_BYTES * b : BEAT_BYTES * (b + 1)], "little") for b in range(BEATS)]


def flit_of(beats):
    return b"".join(beat.to_bytes(BEAT_BYTES, "little") for beat in beats)


def random_flit(rng):
    """Framed flit as the sequencer gives it: random bytes 0-249, check bytes zero."""
    return bytes(rng.getrandbits(8) for _ in range(250)) + bytes(6)


class LaneTransmitter:
    """Transmit side of the lane format, one call of step() per cycle.

    Lane numbers are transmitter lane numbers. Blocks go out on the enabled lanes at cycle
    `block_offset` modulo 1,025, flit slots follow back to back at the configured width, and
    slots without a flit carry zero filler. The flits sent are returned with the cycle of their
    last word."""

    def __init__(self, rng, param=0, block_offset=0):
        self.rng = rng
        self.param = param
        self.cycle = 0
        self.block_offset = block_offset
        self.enable = 0xF
        self.lanes = [0, 1, 2, 3]
        self.width = 4
        self.send_flits = True
        self.slot_words = None
        self.slot_position = 0
        self.sent = []

    def position(self):
        return (self.cycle - self.block_offset) % BLOCK_PERIOD

    def step(self):
        """Lane words (by transmitter lane number) and idle mask for this cycle."""
        position = self.position()
        words = [0] * LANES
        if position == 0:
            for lane in range(LANES):
                words[lane] = block_word(lane, self.param)
        else:
            index = position - 1
            length = words_per_flit(self.width)
            if index % length == 0:
                if self.send_flits:
                    flit = fec_encode(random_flit(self.rng))
                    self.slot_words = stripe(flit, self.width)
                    self.sent.append([flit, self.cycle + length - 1, tuple(self.lanes[: self.width])])
                else:
                    self.slot_words = None
                self.slot_position = 0
            for lane in range(LANES):
                plain = 0
                if self.slot_words is not None and lane in self.lanes[: self.width]:
                    plain = self.slot_words[self.lanes.index(lane)][self.slot_position]
                words[lane] = plain ^ keystream(lane)[index]
            self.slot_position += 1
        idle = 0
        for lane in range(LANES):
            if not (self.enable >> lane) & 1:
                words[lane] = 0
                idle |= 1 << lane
        self.cycle += 1
        return words, idle
