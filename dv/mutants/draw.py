#!/usr/bin/env python3
"""Draw mutant lines of one unit with shuf and append them to the mutant table."""

import argparse
import csv
import hashlib
import re
import subprocess
import sys
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parent.parent.parent
RTL_ROOT = REPO_ROOT / "rtl"
TABLE = Path(__file__).resolve().parent / "mutants.csv"

# shuf reads its randomness from a file made from this string, so every draw
# sees the same order of lines
SEED_STRING = "umangite-ll mutants"
RANDOM_SOURCE_BYTES = 1 << 20

COLUMNS = [
    "id",
    "unit",
    "file",
    "line",
    "old_text",
    "new_text",
    "operator",
    "class",
    "test",
    "active",
    "waiver",
]

HEADER_COMMENT = (
    "# Deliberate test bugs: each row is applied to a copy of rtl/ by run.py, "
    "never to the design itself\n"
)

SKIPPED_LINE = re.compile(
    r"^\s*(//|/\*|\*|`|module\b|endmodule\b|input\b|output\b|inout\b|parameter\b"
    r"|localparam\b|typedef\b|import\b|package\b|logic\b|wire\b|genvar\b)"
)

CONTROL_WORDS = re.compile(
    r"\b(if|case|else)\b|state|valid|ready|enable|count|rst_n|reset|full|empty|"
    r"pointer|credit|sequence|grant|request|busy|done|start|last",
    re.IGNORECASE,
)


def code_part(text):
    index = text.find("//")
    return text if index < 0 else text[:index]


def invert_condition(text):
    match = re.search(r"\bif \(", text)
    if not match:
        return None
    start = match.end()
    depth = 1
    for position in range(start, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                inner = text[start:position]
                return text[:start] + "!(" + inner + ")" + text[position:]
    return None


def replace_first(pattern, replacement):
    def operator(text):
        code = code_part(text)
        match = re.search(pattern, code)
        if not match:
            return None
        new = match.expand(replacement)
        return text[: match.start()] + new + text[match.end() :]

    return operator


def off_by_one(text):
    code = code_part(text)
    match = re.search(r"(\d+'[dh])([0-9a-fA-F]+)\b", code)
    if match:
        base = 10 if match.group(1).endswith("d") else 16
        value = int(match.group(2), base) + 1
        digits = str(value) if base == 10 else format(value, "x")
        return text[: match.start(2)] + digits + text[match.end(2) :]
    match = re.search(r"(?<![\w'\[:.$])(\d+)(?![\w':\]])", code)
    if match and "[" not in code:
        return text[: match.start()] + str(int(match.group(1)) + 1) + text[match.end() :]
    return None


def stuck_enable(text):
    code = code_part(text)
    match = re.search(
        r"^(\s*(?:assign\s+)?\w*(?:enable|valid|ready|_en)\w*\s*<?=\s*)([^;]+);", code
    )
    if not match or match.group(2).strip() in ("'0", "1'b0"):
        return None
    return text[: match.start(2)] + "'0" + text[match.end(2) :]


def and_to_or(text):
    code = code_part(text)
    match = re.search(r" (&&|&) ", code)
    if not match:
        return None
    new = " || " if match.group(1) == "&&" else " | "
    return text[: match.start()] + new + text[match.end() :]


def swap_constant(text):
    code = code_part(text)
    match = re.search(r"1'b([01])", code)
    if not match:
        return None
    flipped = "1" if match.group(1) == "0" else "0"
    return text[: match.start(1)] + flipped + text[match.end(1) :]


def drop_reset_value(text):
    code = code_part(text)
    match = re.search(r"^(\s*)([\w.\[\]]+\s*<=\s*)('0|'1|\d+'[bdh]\w+|[A-Z]\w*)\s*;", code)
    if not match:
        return None
    return text[: match.start(2)] + ";" + text[match.end() :]


# fixed operator list, in the order they are tried
OPERATORS = [
    ("invert_condition", invert_condition),
    ("eq_to_ne", replace_first(r" == ", " != ")),
    ("ne_to_eq", replace_first(r" != ", " == ")),
    ("lt_to_le", replace_first(r" < ", " <= ")),
    ("ge_to_gt", replace_first(r" >= ", " > ")),
    ("and_to_or", and_to_or),
    ("plus_to_minus", replace_first(r" \+ ", " - ")),
    ("swap_constant", swap_constant),
    ("drop_reset_value", drop_reset_value),
    ("off_by_one", off_by_one),
    ("stuck_enable", stuck_enable),
]

CONTROL_OPERATORS = {
    "invert_condition",
    "eq_to_ne",
    "ne_to_eq",
    "lt_to_le",
    "ge_to_gt",
    "drop_reset_value",
    "stuck_enable",
}


def random_source(path):
    chunks = []
    counter = 0
    while len(chunks) * 32 < RANDOM_SOURCE_BYTES:
        chunks.append(hashlib.sha256(f"{SEED_STRING}:{counter}".encode()).digest())
        counter += 1
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_bytes(b"".join(chunks))


def read_table(path):
    rows = []
    if path.exists():
        lines = [line for line in path.read_text().splitlines() if not line.startswith("#")]
        rows = list(csv.DictReader(lines))
    return rows


def write_table(path, rows):
    with open(path, "w", newline="", encoding="utf-8") as handle:
        handle.write(HEADER_COMMENT)
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--test", required=True, help="pytest node id that should catch the faults")
    parser.add_argument("--control", type=int, default=0, help="control-logic rows to draw")
    parser.add_argument("--data", type=int, default=0, help="data-path rows to draw")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("files", nargs="+", help="RTL files, relative to rtl/")
    arguments = parser.parse_args()

    source = REPO_ROOT / "build" / "mutants" / "random_source.bin"
    random_source(source)

    candidates = []
    for name in arguments.files:
        lines = (RTL_ROOT / name).read_text().splitlines()
        candidates += [f"{name}:{number}" for number, text in enumerate(lines, 1) if text.strip()]
    shuffled = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="\n".join(candidates) + "\n",
        capture_output=True,
        text=True,
        check=True,
    ).stdout.split()

    rows = read_table(arguments.table)
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    wanted = {"control": arguments.control, "data": arguments.data}

    for entry in shuffled:
        if not any(wanted.values()):
            break
        name, number = entry.rsplit(":", 1)
        if (name, number) in taken:
            continue
        text = (RTL_ROOT / name).read_text().splitlines()[int(number) - 1]
        if SKIPPED_LINE.match(text):
            continue
        applicable = []
        for operator_name, function in OPERATORS:
            new = function(text)
            if new is not None and new != text:
                applicable.append((operator_name, new))
        if not applicable:
            continue
        # stable pick among the operators that fit this line
        digest = hashlib.sha256(f"{SEED_STRING}:{entry}".encode()).digest()
        operator_name, new = applicable[digest[0] % len(applicable)]
        control = operator_name in CONTROL_OPERATORS or CONTROL_WORDS.search(code_part(text))
        kind = "control" if control else "data"
        if wanted[kind] == 0:
            continue
        wanted[kind] -= 1
        rows.append(
            {
                "id": f"M{next_id:03d}",
                "unit": arguments.unit,
                "file": name,
                "line": number,
                "old_text": text,
                "new_text": new,
                "operator": operator_name,
                "class": kind,
                "test": arguments.test,
                "active": "yes",
                "waiver": "",
            }
        )
        taken.add((name, number))
        next_id += 1

    write_table(arguments.table, rows)
    if any(wanted.values()):
        print(f"draw: short of applicable lines, still wanted {wanted}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
