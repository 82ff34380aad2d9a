"""Flit FEC reference: reedsolo for encoding and decoding, galois for an independent locator."""

import galois
import numpy as np
import reedsolo

FLIT_BYTES = 256
CODEWORDS = 3
BEAT_BYTES = 32
BEATS = FLIT_BYTES // BEAT_BYTES
CHECK_SYMBOLS = 2
HEADER_BYTES = 6
DIRECTORY_TOP = 241
DIRECTORY_RECORDS = 15
LANE_WORD_BYTES = 8

GF = galois.GF(2**8, irreducible_poly=0x11D)
ALPHA = GF(2)
CODEC = reedsolo.RSCodec(CHECK_SYMBOLS, fcr=0, prim=0x11D, generator=2)


def codeword_length(codeword):
    return len(range(codeword, FLIT_BYTES, CODEWORDS))


def codeword_bytes(flit, codeword):
    return bytearray(flit[codeword::CODEWORDS])


def encode(data):
    """Fill the check bytes of a flit whose bytes 0-249 are given."""
    flit = bytearray(data[:FLIT_BYTES]) + bytearray(FLIT_BYTES - len(data))
    for codeword in range(CODEWORDS):
        message = codeword_bytes(flit, codeword)[:-CHECK_SYMBOLS]
        encoded = CODEC.encode(bytes(message))
        flit[codeword::CODEWORDS] = encoded
    return flit


def reference_decode(flit):
    """Per codeword (kind, flit byte, XOR value), kind one of clean, fixed, uncorrectable.

    Also returns the flit with every fixed codeword corrected.
    """
    corrected = bytearray(flit)
    verdicts = []
    for codeword in range(CODEWORDS):
        received = codeword_bytes(flit, codeword)
        try:
            _, decoded, _ = CODEC.decode(bytes(received))
        except reedsolo.ReedSolomonError:
            verdicts.append(("uncorrectable", 0, 0))
            continue
        diff = [i for i in range(len(received)) if decoded[i] != received[i]]
        if not diff:
            verdicts.append(("clean", 0, 0))
            continue
        assert len(diff) == 1, "two symbols changed by a two-check-symbol code"
        position = CODEWORDS * diff[0] + codeword
        value = decoded[diff[0]] ^ received[diff[0]]
        corrected[position] ^= value
        verdicts.append(("fixed", position, value))
    return verdicts, corrected


def _powers(length):
    return ALPHA ** np.arange(length - 1, -1, -1)


POWERS = {length: _powers(length) for length in {codeword_length(c) for c in range(CODEWORDS)}}


def galois_decode(flit):
    """The same verdicts from the syndromes, for a cross-check of the reference."""
    verdicts = []
    for codeword in range(CODEWORDS):
        received = GF(np.frombuffer(bytes(codeword_bytes(flit, codeword)), dtype=np.uint8))
        length = len(received)
        s0 = np.sum(received)
        s1 = np.sum(received * POWERS[length])
        if s0 == 0 and s1 == 0:
            verdicts.append(("clean", 0, 0))
            continue
        if s0 == 0 or s1 == 0:
            verdicts.append(("uncorrectable", 0, 0))
            continue
        degree = int((s1 / s0).log(ALPHA))
        if degree >= length:
            verdicts.append(("uncorrectable", 0, 0))
            continue
        index = length - 1 - degree
        verdicts.append(("fixed", CODEWORDS * index + codeword, int(s0)))
    return verdicts


def lane_counts(verdicts, width, lane_map):
    """Corrected bytes per logical lane: flit byte k went out on active slot k mod W."""
    counts = [0] * 4
    for kind, position, _ in verdicts:
        if kind == "fixed":
            counts[lane_map[position % width]] += 1
    return counts


def header_bytes(flit):
    return list(flit[:HEADER_BYTES])


def directory_bytes(flit):
    return [flit[DIRECTORY_TOP - record] for record in range(DIRECTORY_RECORDS)]


def stripe(flit, width):
    """Bit stream of each active slot: lane byte m bit b is stream bit 8m + b."""
    streams = []
    for slot in range(width):
        value = 0
        for index, byte in enumerate(flit[slot::width]):
            value |= byte << (8 * index)
        streams.append(value)
    return streams


def unstripe(streams, width):
    flit = bytearray(FLIT_BYTES)
    per_lane = FLIT_BYTES // width
    for slot in range(width):
        for index in range(per_lane):
            flit[slot + width * index] = (streams[slot] >> (8 * index)) & 0xFF
    return flit


def burst(flit, width, slot, start_bit, length, rng, solid=False):
    """Flip a burst of `length` bits (first and last always flipped) on one slot's bit stream."""
    if length == 1:
        pattern = 1
    elif solid:
        pattern = (1 << length) - 1
    else:
        pattern = 1 | (1 << (length - 1)) | (rng.getrandbits(length) & ((1 << length) - 1))
    streams = stripe(flit, width)
    streams[slot] ^= pattern << start_bit
    return unstripe(streams, width)


def lane_bits(width):
    return 8 * FLIT_BYTES // width
