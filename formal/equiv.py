#!/usr/bin/env python3
"""Proves a waived packer arbiter mutant equivalent: applies its row to a copy and runs patch.sby."""

import argparse
import csv
import subprocess
import sys
from pathlib import Path

FORMAL = Path(__file__).resolve().parent
REPO = FORMAL.parent
WORK = REPO / "build" / "equiv"
MUTANT = WORK / "um_packer_arbiter_mutant.sv"
ARBITER = "packer/um_packer_arbiter.sv"


def read_row(table, ident):
    lines = [line for line in table.read_text().splitlines() if not line.startswith("#")]
    for row in csv.DictReader(lines):
        if row["id"] == ident:
            return row
    sys.exit(f"equiv: {ident} is not in {table}")


def write_mutant(row):
    if row["file"] != ARBITER:
        sys.exit(f"equiv: {row['id']} is in {row['file']}, the miter holds {ARBITER} only")
    lines = (REPO / "rtl" / ARBITER).read_text().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].rstrip() != row["old_text"].rstrip():
        sys.exit(f"equiv: {ARBITER}:{number} no longer reads as the table says")
    lines[number - 1] = row["new_text"]
    text = "\n".join(lines)
    if text.count("module um_packer_arbiter\n") != 1:
        sys.exit("equiv: module header of the arbiter not found")
    WORK.mkdir(parents=True, exist_ok=True)
    MUTANT.write_text(text.replace("module um_packer_arbiter\n", "module um_packer_arbiter_mutant\n"))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=REPO / "dv" / "mutants" / "mutants.csv")
    parser.add_argument("ident", nargs="?", default="M001")
    arguments = parser.parse_args()

    row = read_row(arguments.table, arguments.ident)
    write_mutant(row)
    folder = WORK / f"patch_{arguments.ident}"
    command = ["sby", "-f", "-d", str(folder), str(FORMAL / "patch.sby")]
    result = subprocess.run(command, cwd=FORMAL, capture_output=True, text=True)
    (WORK / f"patch_{arguments.ident}.log").write_text(result.stdout + result.stderr)
    status = (folder / "status").read_text().split() if (folder / "status").exists() else []
    verdict = status[0] if status else "ERROR"
    print(f"equiv: {arguments.ident} {verdict} (log {folder}/logfile.txt)")
    return 0 if verdict == "PASS" and result.returncode == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
