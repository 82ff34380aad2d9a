"""CRC-64/XZ for flits and CRC-8 for alignment blocks, written from their polynomials."""

CRC64_POLY = 0x42F0E1EBA9EA3693
CRC8_POLY = 0x07
BLOCK_CRC_BITS = 56


def _reflect(value, width):
    result = 0
    for _ in range(width):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


CRC64_POLY_REFLECTED = _reflect(CRC64_POLY, 64)


def _crc64_table():
    table = []
    for byte in range(256):
        crc = byte
        for _ in range(8):
            crc = (crc >> 1) ^ CRC64_POLY_REFLECTED if crc & 1 else crc >> 1
        table.append(crc)
    return table


_TABLE64 = _crc64_table()
_MASK64 = (1 << 64) - 1


def crc64_xz(data):
    """CRC-64/XZ: reflected in and out, initial value and final XOR all ones."""
    crc = _MASK64
    table = _TABLE64
    for byte in data:
        crc = table[(crc ^ byte) & 0xFF] ^ (crc >> 8)
    return crc ^ _MASK64


def crc8_block(value):
    """CRC-8 (0x07, initial zero) over bits 55 down to 0 of an alignment block, MSB first."""
    crc = 0
    for bit_index in range(BLOCK_CRC_BITS - 1, -1, -1):
        bit = (value >> bit_index) & 1
        feedback = ((crc >> 7) & 1) ^ bit
        crc = (crc << 1) & 0xFF
        if feedback:
            crc ^= CRC8_POLY
    return crc
