"""Flit fields: header, link control, payload dwords, CRC and FEC."""

from dataclasses import dataclass

from .crc import crc64_xz
from .fec import CODEWORD_INDICES, CODEWORDS, decode_codeword, rs_decode_flit, rs_encode_flit

FLIT_BYTES = 256
PAYLOAD_BYTE = 6
PAYLOAD_DWORDS = 59
CRC_BYTE = 242
FEC_BYTE = 250
SEQ_MASK = 0x3FF
NUM_LANES = 4

TYPE_PAYLOAD = 0
TYPE_IDLE = 1
TYPE_CONTROL = 2
TYPE_RESERVED = 3

KIND_NONE = 0
KIND_ACK = 1
KIND_NAK = 2
KIND_GOBACK = 3
KIND_NAMES = {KIND_NONE: "none", KIND_ACK: "ack", KIND_NAK: "nak", KIND_GOBACK: "goback"}


class FlitError(ValueError):
    """A flit whose fields break the format."""


@dataclass(frozen=True)
class LinkControl:
    kind: int = KIND_NONE
    seq: int = 0
    credits: tuple = (0, 0, 0, 0)

    def encode(self):
        value = (self.kind & 3) | ((self.seq & SEQ_MASK) << 2)
        for index, counter in enumerate(self.credits):
            value |= (counter & 0x1F) << (12 + 5 * index)
        return value

    @classmethod
    def decode(cls, value):
        credits = tuple((value >> (12 + 5 * index)) & 0x1F for index in range(4))
        return cls(kind=value & 3, seq=(value >> 2) & SEQ_MASK, credits=credits)


def flit_header(seq, flit_type, records):
    return (seq & SEQ_MASK) | ((flit_type & 3) << 10) | ((records & 0xF) << 12)


def build_flit(seq, flit_type, link_control, payload_dwords=None, records=0):
    """Assemble a complete flit with CRC and check symbols.

    `payload_dwords` is a list of 59 dwords (the record directory already in
    the top dwords), or None for an all-zero payload.
    """
    flit = bytearray(FLIT_BYTES)
    header = flit_header(seq, flit_type, records)
    flit[0:2] = header.to_bytes(2, "little")
    lc_value = link_control.encode() if isinstance(link_control, LinkControl) else link_control
    flit[2:6] = lc_value.to_bytes(4, "little")
    if payload_dwords is not None:
        if len(payload_dwords) != PAYLOAD_DWORDS:
            raise FlitError("payload must be 59 dwords")
        for index, dword in enumerate(payload_dwords):
            flit[PAYLOAD_BYTE + 4 * index : PAYLOAD_BYTE + 4 * index + 4] = dword.to_bytes(
                4, "little"
            )
    flit[CRC_BYTE:FEC_BYTE] = crc64_xz(flit[:CRC_BYTE]).to_bytes(8, "little")
    return rs_encode_flit(flit)


@dataclass
class ParsedFlit:
    seq: int
    flit_type: int
    records: int
    link_control: LinkControl
    payload_dwords: list
    crc_ok: bool
    raw: bytes

    @property
    def directory(self):
        """Record bytes 0..records-1 (record r at flit byte 241 - r)."""
        return [self.raw[241 - index] for index in range(self.records)]


def parse_flit(flit):
    header = int.from_bytes(flit[0:2], "little")
    payload = [
        int.from_bytes(flit[PAYLOAD_BYTE + 4 * index : PAYLOAD_BYTE + 4 * index + 4], "little")
        for index in range(PAYLOAD_DWORDS)
    ]
    crc_ok = crc64_xz(flit[:CRC_BYTE]) == int.from_bytes(flit[CRC_BYTE:FEC_BYTE], "little")
    return ParsedFlit(
        seq=header & SEQ_MASK,
        flit_type=(header >> 10) & 3,
        records=(header >> 12) & 0xF,
        link_control=LinkControl.decode(int.from_bytes(flit[2:6], "little")),
        payload_dwords=payload,
        crc_ok=crc_ok,
        raw=bytes(flit),
    )


@dataclass
class Judgement:
    """How a receiver must judge a received flit."""

    good: bool
    uncorrectable: bool
    crc_error: bool
    corrected_positions: list
    flit: bytes


def check_flit(received):
    """Judge a received flit as the specification's receiver does."""
    decoded = rs_decode_flit(received)
    if decoded.any_uncorrectable:
        return Judgement(False, True, False, decoded.corrected_positions, decoded.flit)
    crc_ok = crc64_xz(decoded.flit[:CRC_BYTE]) == int.from_bytes(
        decoded.flit[CRC_BYTE:FEC_BYTE], "little"
    )
    return Judgement(crc_ok, False, not crc_ok, decoded.corrected_positions, decoded.flit)


# Codeword outcomes
CLEAN = "clean"
CORRECTED = "corrected"
MISCORRECTED = "miscorrected"
UNCORRECTABLE = "uncorrectable"
UNDETECTED = "undetected"


@dataclass
class LaneJudgement:
    """A received flit judged with its lanes: codeword outcomes, verdict and the per-lane counts."""

    judgement: Judgement
    codewords: list
    changed_by_lane: tuple
    lane_corrected: tuple
    lane_uncorrectable: tuple

    @property
    def rejected(self):
        return not self.judgement.good

    def counters(self):
        """Increments of the receiver's registers for this one flit."""
        return {
            "UNCORRECTABLE": int(self.judgement.uncorrectable),
            "CRC_ERRORS": int(self.judgement.crc_error),
            "LANE_CORRECTED": self.lane_corrected,
            "LANE_UNCORRECTABLE": self.lane_uncorrectable,
        }


def error_pattern(errors):
    """A 256-byte error pattern from a dict of flit byte to error value, or the pattern itself."""
    if isinstance(errors, dict):
        pattern = bytearray(FLIT_BYTES)
        for position, value in errors.items():
            pattern[position] ^= value
        return bytes(pattern)
    if len(errors) != FLIT_BYTES:
        raise FlitError("error pattern must be 256 bytes")
    return bytes(errors)


def lane_of(position, lane_map):
    """Logical lane that carried flit byte `position`, with lane_map[slot] the logical lane of each active slot."""
    return lane_map[position % len(lane_map)]


def judge_lanes(clean, errors, lane_map):
    """Judge `clean` received with `errors` over the active lanes `lane_map` and charge the lanes.

    A rejected flit (an uncorrectable codeword, or a CRC failure after correction) adds one to
    every lane on which the decoder changed at least one byte, miscorrections included. A good
    flit adds its corrected bytes to each lane's corrected count instead.
    """
    if len(lane_map) not in (1, 2, 4) or len(set(lane_map)) != len(lane_map):
        raise FlitError(f"lane map {lane_map} is not a width of 1, 2 or 4")
    pattern = error_pattern(errors)
    received = bytes(a ^ b for a, b in zip(clean, pattern))
    judged = check_flit(received)

    # A correction that removes exactly the error at its position is a true one. An error
    # pattern that is itself a codeword (as from crc_only_pattern) is undetected instead.
    outcomes = []
    for index in range(CODEWORDS):
        positions = CODEWORD_INDICES[index]
        fixed, position, ok = decode_codeword([received[p] for p in positions])
        if not ok:
            outcomes.append(UNCORRECTABLE)
        elif position is None:
            hit = any(pattern[p] for p in positions)
            outcomes.append(UNDETECTED if hit else CLEAN)
        else:
            change = fixed[position] ^ received[positions[position]]
            outcomes.append(CORRECTED if change == pattern[positions[position]] else MISCORRECTED)

    changed = [0] * NUM_LANES
    for position in judged.corrected_positions:
        changed[lane_of(position, lane_map)] += 1
    if judged.good:
        corrected = tuple(changed)
        charged = (0,) * NUM_LANES
    else:
        corrected = (0,) * NUM_LANES
        charged = tuple(int(count > 0) for count in changed)
    return LaneJudgement(judged, outcomes, tuple(changed), corrected, charged)


def crc_only_pattern(position, value=0x01):
    """Error pattern that changes one byte and the check symbols with it, so that every codeword
    arrives clean and only the CRC fails."""
    if position >= FEC_BYTE:
        raise FlitError("the changed byte must lie before the check symbols")
    pattern = bytearray(FLIT_BYTES)
    pattern[position] = value
    return rs_encode_flit(bytes(pattern))


def lane_burst(lane_map, lane, first_byte, values):
    """Errors on consecutive bytes of one logical lane, starting at its lane byte `first_byte`."""
    width = len(lane_map)
    slot = lane_map.index(lane)
    return {(first_byte + offset) * width + slot: value for offset, value in enumerate(values) if value}
