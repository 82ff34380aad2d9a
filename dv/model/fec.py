"""Three interleaved RS(n, n-2) codewords over GF(2^8), written from the field and generator."""

from dataclasses import dataclass, field

FLIT_BYTES = 256
CODEWORDS = 3
GF_POLY = 0x11D
CHECK_POSITIONS = {0: (252, 255), 1: (250, 253), 2: (251, 254)}

# Field tables, alpha = 2
EXP = [0] * 512
LOG = [0] * 256
_value = 1
for _power in range(255):
    EXP[_power] = _value
    LOG[_value] = _power
    _value <<= 1
    if _value & 0x100:
        _value ^= GF_POLY
for _power in range(255, 512):
    EXP[_power] = EXP[_power - 255]


def gf_mul(a, b):
    if a == 0 or b == 0:
        return 0
    return EXP[LOG[a] + LOG[b]]


def gf_div(a, b):
    if b == 0:
        raise ZeroDivisionError
    if a == 0:
        return 0
    return EXP[(LOG[a] - LOG[b]) % 255]


# Generator (x + alpha^0)(x + alpha^1) = x^2 + g1 x + g0
G1 = 1 ^ 2
G0 = gf_mul(1, 2)


def codeword_indices(index):
    """Flit byte positions of codeword `index`, highest-degree coefficient first."""
    return list(range(index, FLIT_BYTES, CODEWORDS))


CODEWORD_INDICES = [codeword_indices(index) for index in range(CODEWORDS)]


def rs_parity(message):
    """Two check symbols of a systematic codeword: remainder of m(x) x^2 mod g(x)."""
    high = 0
    low = 0
    for symbol in message:
        feedback = symbol ^ high
        high = low ^ gf_mul(feedback, G1)
        low = gf_mul(feedback, G0)
    return [high, low]


def rs_encode_flit(flit):
    """Return the flit with bytes 250-255 set to the check symbols."""
    flit = bytearray(flit)
    for index in range(CODEWORDS):
        positions = CODEWORD_INDICES[index]
        message = [flit[position] for position in positions[:-2]]
        high, low = rs_parity(message)
        flit[positions[-2]] = high
        flit[positions[-1]] = low
    return bytes(flit)


def syndromes(codeword):
    """S0 = c(alpha^0), S1 = c(alpha^1) with the first symbol the highest degree."""
    s0 = 0
    s1 = 0
    for symbol in codeword:
        s0 ^= symbol
        s1 = gf_mul(s1, 2) ^ symbol
    return s0, s1


@dataclass
class FecDecodeResult:
    """Outcome of decoding one flit: corrected bytes and per-codeword status."""

    flit: bytes
    uncorrectable: list = field(default_factory=lambda: [False] * CODEWORDS)
    corrected_positions: list = field(default_factory=list)

    @property
    def any_uncorrectable(self):
        return any(self.uncorrectable)


def decode_codeword(codeword):
    """Correct at most one symbol. Returns (codeword, position or None, ok)."""
    s0, s1 = syndromes(codeword)
    if s0 == 0 and s1 == 0:
        return list(codeword), None, True
    if s0 == 0 or s1 == 0:
        return list(codeword), None, False
    degree = (LOG[s1] - LOG[s0]) % 255
    length = len(codeword)
    if degree >= length:
        return list(codeword), None, False
    position = length - 1 - degree
    fixed = list(codeword)
    fixed[position] ^= s0
    return fixed, position, True


def rs_decode_flit(flit):
    """Decode the three codewords of a received flit."""
    out = bytearray(flit)
    result = FecDecodeResult(flit=b"")
    for index in range(CODEWORDS):
        positions = CODEWORD_INDICES[index]
        fixed, position, ok = decode_codeword([flit[p] for p in positions])
        if not ok:
            result.uncorrectable[index] = True
            continue
        if position is not None:
            flit_position = positions[position]
            out[flit_position] = fixed[position]
            result.corrected_positions.append(flit_position)
    result.flit = bytes(out)
    return result
