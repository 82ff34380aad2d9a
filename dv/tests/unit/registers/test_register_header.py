"""The software register header against the register model, read as strict preprocessor text."""

import operator
import re

import pytest

import reg_model
from cocotb_run import REPO_ROOT
from reg_model import (
    COUNTER_NAMES,
    IRQ_NAMES,
    LANE_BLOCK_ERRORS,
    LANE_CORRECTED,
    LANE_UNCORRECTABLE,
    MASK32,
    RECEIVE_DISCARDED,
    REGISTERS,
    STATUS,
    RegisterModel,
    all_counter_addresses,
    counter_address,
)

HEADER = REPO_ROOT / "sw" / "um_link_regs.h"
GUARD = "UM_LINK_REGS_H"
LANES = 4
ALL_STROBES = 0xF

# Header names of the model's fields, by register
FIELD_NAMES = {
    "CTRL": {
        "link_enable": "ENABLE",
        "allowed_lanes": "LANES",
        "restart": "RESTART",
        "retrain": "RETRAIN",
    },
    "STATUS": {
        "state": "STATE",
        "tx_width": "TX_WIDTH",
        "rx_width": "RX_WIDTH",
        "session": "SESSION",
        "session_confirmed": "CONFIRMED",
        "lanes_reversed": "REVERSED",
        "tx_map": "TX_MAP",
        "rx_map": "RX_MAP",
    },
    "LANE_STATUS": {
        "lane_locked": "LOCKED",
        "rx_lane_good": "RX_GOOD",
        "far_lane_good": "FAR_GOOD",
        "lane_degraded": "DEGRADED",
    },
    "OCCUPANCY": {
        "retry_outstanding": "RETRY",
        "hold_occupancy": "HOLD",
    },
    "REPLAY_TIMER": {
        "replay_timeout": "REPLAY",
        "nak_retry_timeout": "NAK",
    },
    "ROUND_TRIP": {
        "round_trip_x4": "X4",
        "round_trip_x2": "X2",
        "round_trip_x1": "X1",
    },
    "LIMITS": {
        "escalation_limit": "ESCALATE",
        "lock_miss_limit": "LOCK_MISS",
        "check_pass_count": "CHECK_PASS",
        "pause_timeout": "PAUSE_TIMEOUT",
    },
    # A register that holds one field names no field
    "DEGRADE_WINDOW": {"degrade_window": ""},
    "DEGRADE_THRESHOLD": {"degrade_threshold": ""},
    "TRAIN_TIMEOUT": {"train_timeout": ""},
    # Named bit by bit from FATAL_CAUSE_BITS
    "FATAL_CAUSE": {"fatal_cause": None},
}

# The model keeps these as plain numbers, so they are typed from the interface's register table
FATAL_CAUSE_BITS = [
    "BAD_LENGTH",
    "MALFORMED",
    "NO_MESSAGE",
    "BEYOND_CREDIT",
    "CREDIT_OVERFLOW",
    "RECEIVE_STATE",
    "REPLAY_STUCK",
    "TRANSMIT_STATE",
]
VERSION_FIELDS = {"MINOR": (0, 16), "MAJOR": (16, 16)}
WIDTH_CODES = {"NONE": 0, "X1": 1, "X2": 2, "X4": 3}
MAP_SLOTS = 4
MAP_SLOT_BITS = 2

CONSTANT_REGISTERS = ("ID", "VERSION")
PULSES = ("restart", "retrain")


class HeaderError(ValueError):
    """A line or expression of the header that the reader does not understand."""


# Header reader

NAME = r"[A-Za-z_][A-Za-z0-9_]*"
COMMENT = r"/\*(?:(?!\*/).)*\*/"
LINE_FORMS = {
    "blank": re.compile(r"\s*"),
    "comment": re.compile(rf"\s*{COMMENT}\s*"),
    "ifndef": re.compile(rf"#ifndef ({NAME})\s*"),
    "define": re.compile(rf"#define ({NAME})(?:\(({NAME}(?:, {NAME})*)\))?(?:\s+(\S.*?))?\s*"),
    "endif": re.compile(rf"#endif(?:\s+{COMMENT})?\s*"),
}
TOKEN = re.compile(r"\s*(?:(0[xX][0-9A-Fa-f]+|[1-9][0-9]*|0)[uU]?|(" + NAME + r")|(<<|>>|[+*&|()]))")

# Binary operators with their C precedence, tightest last
BINARY = {
    "|": (1, operator.or_),
    "&": (2, operator.and_),
    "<<": (3, operator.lshift),
    ">>": (3, operator.rshift),
    "+": (4, operator.add),
    "*": (5, operator.mul),
}


def tokens(text, where):
    found = []
    position = 0
    text = text.rstrip()
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match:
            raise HeaderError(f"{where}: cannot read {text[position:]!r}")
        literal, name, operator = match.groups()
        if literal:
            found.append(("number", int(literal, 0)))
        elif name:
            found.append(("name", name))
        else:
            found.append(("op", operator))
        position = match.end()
    return found


def check_hygiene(body, params, where):
    """A body of more than one token sits in parentheses, and so does every use of a parameter."""
    if len(body) > 1:
        depth = 0
        for token in body[:-1]:
            depth += {("op", "("): 1, ("op", ")"): -1}.get(token, 0)
            if depth == 0:
                raise HeaderError(f"{where}: expression is not enclosed in parentheses")
    for index, (kind, value) in enumerate(body):
        if kind != "name":
            continue
        if value not in params:
            raise HeaderError(f"{where}: {value} is not a parameter")
        enclosed = 0 < index < len(body) - 1 and body[index - 1] == ("op", "(") and body[index + 1] == ("op", ")")
        if not enclosed:
            raise HeaderError(f"{where}: parameter {value} is not in parentheses")


def read_header(path):
    """Macros of the header as {name: (parameters or None, tokens)}; any other line fails."""
    lines = path.read_text().splitlines()
    macros = {}
    directives = []
    for number, line in enumerate(lines, 1):
        where = f"{path.name}:{number}"
        form = next((name for name, pattern in LINE_FORMS.items() if pattern.fullmatch(line)), None)
        if form is None:
            raise HeaderError(f"{where}: line not understood: {line!r}")
        if form in ("blank", "comment"):
            continue
        directives.append((form, number))
        if form == "ifndef":
            if LINE_FORMS["ifndef"].fullmatch(line).group(1) != GUARD or len(directives) != 1:
                raise HeaderError(f"{where}: the header must open with #ifndef {GUARD}")
        elif form == "define":
            name, params, body = LINE_FORMS["define"].fullmatch(line).groups()
            if len(directives) == 2:
                if name != GUARD or params or body:
                    raise HeaderError(f"{where}: #define {GUARD} must follow #ifndef {GUARD}")
                continue
            if len(directives) < 2:
                raise HeaderError(f"{where}: definition outside the include guard")
            if name in macros:
                raise HeaderError(f"{where}: {name} defined twice")
            if not body:
                raise HeaderError(f"{where}: {name} has no value")
            params = tuple(params.split(", ")) if params else None
            body_tokens = tokens(body, where)
            check_hygiene(body_tokens, params or (), where)
            macros[name] = (params, body_tokens)
    forms = [form for form, _ in directives]
    if forms[:2] != ["ifndef", "define"] or forms[-1:] != ["endif"] or forms.count("endif") != 1:
        raise HeaderError(f"{path.name}: include guard incomplete, or #endif not last")
    return macros


def evaluate(body, bindings, where):
    """Value of a macro body in 32-bit unsigned arithmetic; an overflow or a wide shift fails."""
    position = 0

    def primary():
        nonlocal position
        if position >= len(body):
            raise HeaderError(f"{where}: expression ends early")
        kind, value = body[position]
        position += 1
        if kind == "number":
            return value
        if kind == "name":
            return bindings[value]
        if value == "(":
            result = expression(0)
            if position >= len(body) or body[position] != ("op", ")"):
                raise HeaderError(f"{where}: unbalanced parentheses")
            position += 1
            return result
        raise HeaderError(f"{where}: unexpected {value!r}")

    def expression(floor):
        nonlocal position
        left = primary()
        while position < len(body) and body[position][0] == "op" and body[position][1] in BINARY:
            precedence, operation = BINARY[body[position][1]]
            if precedence <= floor:
                break
            symbol = body[position][1]
            position += 1
            right = expression(precedence)
            if symbol in ("<<", ">>") and right >= 32:
                raise HeaderError(f"{where}: shift by {right}")
            left = operation(left, right)
            if left > MASK32:
                raise HeaderError(f"{where}: value above 32 bits")
        return left

    if not body:
        raise HeaderError(f"{where}: empty expression")
    value = expression(0)
    if position != len(body):
        raise HeaderError(f"{where}: cannot read past {body[position][1]!r}")
    if value > MASK32:
        raise HeaderError(f"{where}: value above 32 bits")
    return value


def key(name, arguments=None):
    return name if arguments is None else f"{name}({', '.join(str(value) for value in arguments)})"


def header_values(macros, arguments):
    """Every macro's value, a function-like macro at each of its argument lists."""
    values = {}
    for name, (params, body) in macros.items():
        if params is None:
            values[key(name)] = evaluate(body, {}, name)
            continue
        if name not in arguments:
            raise HeaderError(f"{name}: function-like macro with no known arguments")
        for argument_list in arguments[name]:
            values[key(name, argument_list)] = evaluate(body, dict(zip(params, argument_list)), name)
    return values


# Field layout seen through the model


def layout(bits, where):
    """Fields as {name: (lowest bit, width)} from {(field, field bit): register bit}."""
    placed = {}
    for (name, index), bit in bits.items():
        placed.setdefault(name, {})[index] = bit
    fields = {}
    for name, positions in placed.items():
        low = positions.get(0)
        if low is None or positions != {index: low + index for index in range(len(positions))}:
            raise AssertionError(f"{where}: model field {name} is not a contiguous run of bits")
        fields[name] = (low, len(positions))
    return fields


def single_bit(value, where):
    if value == 0 or value & (value - 1):
        raise AssertionError(f"{where}: the probe moved {value:#x}, not one bit")
    return value.bit_length() - 1


def read_layout(offset):
    """Status fields as the model reads them at a read-only offset, one status bit at a time."""
    model = RegisterModel()
    bits = {}
    for name, low in STATUS.offsets.items():
        for index in range(STATUS.widths[name]):
            value = model.read(offset, 1 << (low + index))
            if value:
                bits[(name, index)] = single_bit(value, f"{offset:#05x} {name}[{index}]")
    return layout(bits, f"{offset:#05x}")


def written(offset, data):
    model = RegisterModel()
    model.cycle((offset, data, ALL_STROBES), 0, 0)
    return model


def write_layout(offset):
    """Configuration fields and pulses that each written bit reaches in the model."""
    full = written(offset, MASK32).config()
    bits = {}
    for bit in range(32):
        cleared = written(offset, MASK32 ^ 1 << bit).config()
        for name in full:
            if full[name] != cleared[name]:
                bits[(name, single_bit(full[name] ^ cleared[name], f"{offset:#05x} bit {bit}"))] = bit
        pulsed = written(offset, 1 << bit)
        for name in PULSES:
            if getattr(pulsed, name):
                bits[(name, 0)] = bit
    return layout(bits, f"{offset:#05x}")


def field_macros(register, field, low, width):
    if width == 1:
        return {f"UM_{register}_{field}": 1 << low}
    mask = ((1 << width) - 1) << low
    if field == "":
        assert low == 0, f"{register}: unnamed field starts at bit {low}"
        return {f"UM_{register}_MASK": mask}
    return {f"UM_{register}_{field}_SHIFT": low, f"UM_{register}_{field}_MASK": mask}


# Expected macros


LANE_ARGUMENTS = [(lane,) for lane in range(LANES)]
ARGUMENTS = {
    "UM_REG_LANE_CORRECTED": LANE_ARGUMENTS,
    "UM_REG_LANE_BLOCK_ERRORS": LANE_ARGUMENTS,
    "UM_REG_LANE_UNCORRECTABLE": LANE_ARGUMENTS,
    "UM_REG_COUNTER": [(index,) for index in range(len(COUNTER_NAMES))],
    "UM_STATUS_MAP_SLOT": [
        (value, slot) for value in range(1 << MAP_SLOTS * MAP_SLOT_BITS) for slot in range(MAP_SLOTS)
    ],
}


def expected_values():
    expected = {}
    by_name = {name: offset for offset, (name, _, _, _) in REGISTERS.items()}

    # Offsets and reset values
    for offset, (name, _, reset, _) in REGISTERS.items():
        expected[f"UM_REG_{name}"] = offset
        expected[f"UM_{name}_VALUE" if name in CONSTANT_REGISTERS else f"UM_{name}_RESET"] = reset
    arrays = {
        "UM_REG_LANE_CORRECTED": LANE_CORRECTED,
        "UM_REG_LANE_BLOCK_ERRORS": LANE_BLOCK_ERRORS,
        "UM_REG_LANE_UNCORRECTABLE": LANE_UNCORRECTABLE,
    }
    for name, base in arrays.items():
        for (lane,) in ARGUMENTS[name]:
            expected[key(name, (lane,))] = base + 4 * lane
    for (index,) in ARGUMENTS["UM_REG_COUNTER"]:
        expected[key("UM_REG_COUNTER", (index,))] = counter_address(index)
    expected["UM_REG_RECEIVE_DISCARDED"] = RECEIVE_DISCARDED
    counter_resets = set(RegisterModel().counters.values())
    assert len(counter_resets) == 1, f"model counters reset to {counter_resets}"
    expected["UM_COUNTER_RESET"] = counter_resets.pop()

    # Fields
    for register, names in FIELD_NAMES.items():
        offset = by_name[register]
        access = REGISTERS[offset][1]
        fields = read_layout(offset) if access == "RO" else write_layout(offset)
        assert set(fields) == set(names), f"{register}: model fields {sorted(fields)}"
        for field, (low, width) in fields.items():
            if names[field] is not None:
                expected.update(field_macros(register, names[field], low, width))
    for field, (low, width) in VERSION_FIELDS.items():
        expected.update(field_macros("VERSION", field, low, width))

    # Fatal causes within the model's field
    fatal_low, fatal_width = read_layout(by_name["FATAL_CAUSE"])["fatal_cause"]
    assert fatal_width == len(FATAL_CAUSE_BITS), f"FATAL_CAUSE is {fatal_width} bits in the model"
    for index, name in enumerate(FATAL_CAUSE_BITS):
        expected[f"UM_FATAL_{name}"] = 1 << (fatal_low + index)

    # Interrupt causes
    enable = REGISTERS[by_name["IRQ_ENABLE"]][3]
    assert REGISTERS[by_name["IRQ_STATUS"]][3] == enable == (1 << len(IRQ_NAMES)) - 1
    for index, name in enumerate(IRQ_NAMES):
        expected[f"UM_IRQ_{name}"] = 1 << index
    expected["UM_IRQ_ALL"] = enable

    # Codes, indexes and sizes
    for name in dir(reg_model):
        if name.startswith("LINK_"):
            expected[f"UM_STATE_{name[len('LINK_'):]}"] = getattr(reg_model, name)
    for name, code in WIDTH_CODES.items():
        expected[f"UM_WIDTH_{name}"] = code
    for index, name in enumerate(COUNTER_NAMES):
        expected[f"UM_COUNTER_{name}"] = index
    expected["UM_NUM_COUNTERS"] = len(COUNTER_NAMES)
    expected["UM_NUM_LANES"] = LANES
    slot_mask = (1 << MAP_SLOT_BITS) - 1
    for value, slot in ARGUMENTS["UM_STATUS_MAP_SLOT"]:
        expected[key("UM_STATUS_MAP_SLOT", (value, slot))] = value >> (MAP_SLOT_BITS * slot) & slot_mask
    return expected


# Tests


def test_header_reads_strictly():
    macros = read_header(HEADER)
    assert macros, "no definitions in the header"


@pytest.mark.parametrize(
    "line",
    [
        "#define UM_REG_SPARE 0x0C4UL",
        "#define UM_REG_SPARE 0x0C4u /* spare */",
        "#define UM_SPARE_MASK 0xFu << 4u",
        "#define UM_REG_SPARE(n) (0x0C4u + 4u * n)",
        "#define UM_REG_SPARE(n) (0x0C4u + UM_REG_ID)",
        "#define UM_SPARE (1u << 32u)",
        "#define UM_SPARE (1u <<)",
        "#if 0",
        "#include <stdint.h>",
        "/* unclosed comment",
    ],
)
def test_reader_refuses(tmp_path, line):
    text = HEADER.read_text().splitlines()
    text.insert(text.index("#endif /* UM_LINK_REGS_H */"), line)
    copy = tmp_path / HEADER.name
    copy.write_text("\n".join(text) + "\n")
    with pytest.raises(HeaderError):
        header_values(read_header(copy), ARGUMENTS)


def test_header_matches_register_model():
    header = header_values(read_header(HEADER), ARGUMENTS)
    expected = expected_values()
    problems = [
        f"{name}: not in the header, model {expected[name]:#x}" for name in sorted(expected.keys() - header.keys())
    ]
    problems += [f"{name}: not in the register model" for name in sorted(header.keys() - expected.keys())]
    problems += [
        f"{name}: header {header[name]:#x}, model {expected[name]:#x}"
        for name in sorted(header.keys() & expected.keys())
        if header[name] != expected[name]
    ]
    assert not problems, "\n".join(problems)


def test_header_covers_the_address_map():
    header = header_values(read_header(HEADER), ARGUMENTS)
    addresses = [value for name, value in header.items() if name.startswith("UM_REG_")]
    assert len(addresses) == len(set(addresses)), "two header offsets name one address"
    assert set(addresses) == set(REGISTERS) | set(all_counter_addresses())
