#!/usr/bin/env python3
"""Apply each active mutant row to a copy of rtl/ and run the test that should kill it."""

import argparse
import csv
import os
import shutil
import signal
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = Path(__file__).resolve().parent / "mutants.csv"
WORK = REPO_ROOT / "build" / "mutants"
MAX_WAIVED = 2

KILLED = "killed"
SURVIVED = "survived"
WAIVED = "survived, waived"
NOT_BUILT = "not built"
LINE_GONE = "line gone"
TIMED_OUT = "timed out"
NO_RESULT = "no result"


def read_table(path):
    lines = [line for line in path.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(lines))


def prepare(row):
    folder = WORK / row["id"]
    shutil.rmtree(folder, ignore_errors=True)
    rtl = folder / "rtl"
    shutil.copytree(REPO_ROOT / "rtl", rtl)

    target = rtl / row["file"]
    if not target.is_file():
        return None, f"{row['file']} is gone"
    lines = target.read_text().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].rstrip() != row["old_text"].rstrip():
        return None, f"{row['file']}:{number} no longer reads as the table says"
    lines[number - 1] = row["new_text"]
    target.write_text("\n".join(lines))
    return folder, ""


def run_row(row, timeout):
    folder, problem = prepare(row)
    if folder is None:
        return LINE_GONE, problem

    status = folder / "status.txt"
    log = folder / "pytest.log"
    environment = dict(os.environ)
    environment["UM_RTL_ROOT"] = str(folder / "rtl")
    environment["UM_RUN_STATUS"] = str(status)
    command = [sys.executable, "-m", "pytest", "-p", "no:xdist", "-x", "-q", row["test"]]

    with open(log, "w", encoding="utf-8") as output:
        process = subprocess.Popen(
            command,
            cwd=REPO_ROOT,
            env=environment,
            stdout=output,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return TIMED_OUT, f"over {timeout} s wall clock, see {log}"

    builds = status.read_text().split("\n") if status.exists() else []
    if any(line.startswith("build-failed") for line in builds):
        return NOT_BUILT, f"see {log}"
    if not any(line.startswith("built") for line in builds):
        return NO_RESULT, f"the test built nothing through cocotb_run (exit {code}), see {log}"
    if code == 0:
        if row.get("waiver", "").strip():
            return WAIVED, row["waiver"].strip()
        return SURVIVED, "the test passed with the fault in place"
    if code == 1:
        return KILLED, ""
    return NO_RESULT, f"pytest exit {code}, see {log}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per row")
    parser.add_argument("--jobs", type=int, default=max(2, os.cpu_count() or 2))
    parser.add_argument("ids", nargs="*", help="run only these rows")
    arguments = parser.parse_args()

    rows = read_table(arguments.table)
    waived = [row["id"] for row in rows if row.get("waiver", "").strip()]
    active = [row for row in rows if row["active"].strip() == "yes"]
    if arguments.ids:
        active = [row for row in active if row["id"] in arguments.ids]
    print(f"mutants: {len(active)} active of {len(rows)} rows in {arguments.table}")
    if len(waived) > MAX_WAIVED:
        print(f"mutants: FAIL, {len(waived)} rows waived, at most {MAX_WAIVED} allowed")
        return 1
    if not active:
        return 0

    WORK.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        results = list(pool.map(lambda row: run_row(row, arguments.timeout), active))

    failures = 0
    for row, (result, detail) in zip(active, results):
        where = f"{row['file']}:{row['line']} {row['operator']}"
        print(f"{row['id']:6} {result:18} {where}  {detail}".rstrip())
        if result not in (KILLED, WAIVED):
            failures += 1
    killed = sum(1 for result, _ in results if result == KILLED)
    print(f"mutants: {killed} killed, {failures} not killed, of {len(active)}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
