"""(72,64) Hsiao SECDED code from the specification's column rule, decoded by syndrome table."""

DATA_BITS = 64
CHECK_BITS = 8
CODE_BITS = DATA_BITS + CHECK_BITS


def _rotate_left(value, amount):
    full = (1 << CHECK_BITS) - 1
    return ((value << amount) | (value >> (CHECK_BITS - amount))) & full


class Secded:
    """Positions 0-63 are data bits and 64-71 check bits 0-7 of the stored codeword."""

    def __init__(self):
        weight_three = [v for v in range(1 << CHECK_BITS) if bin(v).count("1") == 3]
        weight_five = [_rotate_left(0x1F, k) for k in range(CHECK_BITS)]
        self.columns = weight_three + weight_five
        self.columns += [1 << j for j in range(CHECK_BITS)]
        assert len(set(self.columns)) == CODE_BITS
        # one syndrome for every single-bit error
        self.single = {column: position for position, column in enumerate(self.columns)}

    def encode(self, data):
        check = 0
        for position in range(DATA_BITS):
            if (data >> position) & 1:
                check ^= self.columns[position]
        return check

    def decode(self, data, check):
        """Returns (data out, single error, double error)."""
        syndrome = self.encode(data) ^ check
        if syndrome == 0:
            return data, False, False
        position = self.single.get(syndrome)
        if position is None:
            return data, False, True
        if position < DATA_BITS:
            data ^= 1 << position
        return data, True, False
