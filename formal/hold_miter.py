#!/usr/bin/env python3
"""Miter of the hold buffer against an earlier version of it from git, run through hold_miter.sby."""

import argparse
import csv
import io
import subprocess
import sys
import time
from pathlib import Path

from run import declared_properties, run_group

FORMAL = Path(__file__).resolve().parent
REPO = FORMAL.parent
WORK = REPO / "build" / "hold_miter"
PREVIOUS = WORK / "um_hold_buffer_previous.sv"
SOURCE = "rtl/hold/um_hold_buffer.sv"

# Version before R, the slots and the release state took a lost beat one cycle late
BASE = "9def1fc"

TASKS = ("prove", "cover", "pdr", "full")


def write_previous(base):
    result = subprocess.run(
        ["git", "-C", str(REPO), "show", f"{base}:{SOURCE}"], capture_output=True, text=True
    )
    if result.returncode != 0:
        sys.exit(f"hold_miter: {SOURCE} not found at {base}: {result.stderr.strip()}")
    text = result.stdout
    if text.count("module um_hold_buffer\n") != 1:
        sys.exit(f"hold_miter: module header of the hold buffer not found at {base}")
    WORK.mkdir(parents=True, exist_ok=True)
    PREVIOUS.write_text(text.replace("module um_hold_buffer\n", "module um_hold_buffer_previous\n"))


def run_task(task, seconds):
    folder = WORK / task
    log = WORK / f"{task}.log"
    start = time.monotonic()
    _, stopped = run_group(["sby", "-f", "-d", str(folder), "hold_miter.sby", task], log, seconds)
    elapsed = time.monotonic() - start
    status_file = folder / "status"
    status = status_file.read_text().split()[0] if status_file.is_file() else "ERROR"
    if stopped:
        status = "TIMEOUT"

    # Every assertion must pass and every cover be reached, each on a line of its own
    listing = subprocess.run(
        ["sby", "--statusfmt", "csv", "--latest", str(folder)],
        capture_output=True,
        text=True,
        check=False,
    )
    rows = [
        row
        for row in csv.DictReader(io.StringIO(listing.stdout))
        if row.get("kind") in ("ASSERT", "COVER")
    ]
    kind = "COVER" if task == "cover" else "ASSERT"
    declared = declared_properties(folder) or {}
    listed = sum(1 for row in rows if row["kind"] == kind)
    if listed == 0 or listed != declared.get(kind.lower(), 0):
        print(f"  {task} {listed} {kind.lower()} lines for {declared.get(kind.lower(), 0)} in the model")
        status = "ERROR"
    for row in rows:
        name = row["name"].replace("um_hold_buffer_miter.", "").replace("\\", "")
        depth = f" step {row['depth']}" if row.get("depth") else ""
        print(f"  {task} {row['kind'].lower():6} {name:42} {row['status']}{depth}")
        if row["status"] != "PASS":
            status = "FAIL" if status == "PASS" else status
    return status, elapsed, log


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--base", default=BASE, help="commit of the earlier hold buffer")
    parser.add_argument("--seconds", type=int, default=4000, help="limit of each task")
    parser.add_argument("tasks", nargs="*", help=f"any of {', '.join(TASKS)} (prove and cover if none)")
    arguments = parser.parse_args()
    tasks = arguments.tasks or ["prove", "cover"]
    for task in tasks:
        if task not in TASKS:
            parser.error(f"unknown task {task}")

    write_previous(arguments.base)
    failed = False
    for task in tasks:
        status, elapsed, log = run_task(task, arguments.seconds)

        if status == "PASS":
            verdict = {
                "prove": "PASS, proved by k-induction (smtbmc yices)",
                "pdr": "PASS, proved (abc pdr)",
                "full": "PASS, proved by k-induction at the design's sizes (smtbmc yices)",
                "cover": "PASS, every cover reached",
            }[task]
        else:
            verdict = status
            failed = True
        print(f"hold_miter: {task} {verdict} in {elapsed:.0f} s (log {log})")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
