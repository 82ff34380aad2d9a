#!/usr/bin/env python3
"""Runs the SymbiYosys tasks of the replay and hold proofs and prints one line per property."""

import argparse
import configparser
import csv
import io
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

FORMAL = Path(__file__).resolve().parent
REPO = FORMAL.parent

# Longest first, so that two workers finish close together
TASKS = [
    ("replay", "control"),
    ("replay", "data"),
    ("hold", "prove"),
    ("hold", "bmc"),
    ("replay", "data_unit"),
    ("replay", "progress"),
    ("replay", "cover"),
    ("hold", "cover"),
]


def task_options(sby_file, task):
    """Mode, depth, engine and time limit of one task, read from its .sby file."""
    options = {"mode": None, "depth": None, "timeout": None, "engine": None}
    section = None
    for raw in sby_file.read_text().splitlines():
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        if line.startswith("["):
            section = line.strip("[]")
            continue
        if ":" in line.split()[0]:
            tag, line = line.split(":", 1)
            if tag.strip() != task:
                continue
            line = line.strip()
        if section == "options":
            key, _, value = line.partition(" ")
            if key in options:
                options[key] = value.strip()
        elif section == "engines" and options["engine"] is None:
            options["engine"] = line
    return options


def property_name(name):
    name = name.replace("\\", "")
    name = re.sub(r"^um_\w+_formal\.", "", name)
    name = name.replace("u_dut.u_replay_checker.", "checker.")
    name = name.replace("u_props.g_control.", "").replace("u_props.g_data.", "")
    name = name.replace("u_props.g_progress.", "").replace("u_props.", "")
    name = name.replace("g_lemmas.", "lemma.")
    return name


def run_task(unit, task, build):
    sby_file = FORMAL / f"{unit}.sby"
    workdir = build / f"{unit}_{task}"
    options = task_options(sby_file, task)
    start = time.monotonic()
    log = build / f"{unit}_{task}.log"
    with open(log, "w", encoding="utf-8") as handle:
        result = subprocess.run(
            ["sby", "-f", "-d", str(workdir), str(sby_file), task],
            cwd=FORMAL,
            stdout=handle,
            stderr=subprocess.STDOUT,
            check=False,
        )
    seconds = time.monotonic() - start
    status_file = workdir / "status"
    status = status_file.read_text().split()[0] if status_file.is_file() else "ERROR"
    rows = []
    listing = subprocess.run(
        ["sby", "--statusfmt", "csv", "--latest", str(workdir)],
        capture_output=True,
        text=True,
        check=False,
    )
    for row in csv.DictReader(io.StringIO(listing.stdout)):
        if row.get("kind") in ("ASSERT", "COVER"):
            rows.append(row)
    return {
        "unit": unit,
        "task": task,
        "options": options,
        "seconds": seconds,
        "status": status,
        "returncode": result.returncode,
        "rows": rows,
        "log": log,
    }


def verdict(report, row):
    options = report["options"]
    engine = options["engine"]
    if row["kind"] == "COVER":
        if row["status"] == "PASS":
            return True, f"reached at step {row.get('depth') or '?'} ({engine})"
        return False, f"NOT REACHED within depth {options['depth']} ({row['status'].lower()})"
    if row["status"] == "PASS":
        if options["mode"] == "bmc":
            return True, f"bounded at depth {options['depth']} ({engine})"
        return True, f"proved ({engine})"
    if row["status"] == "FAIL":
        step = row.get("depth") or "?"
        return False, f"FAILED at step {step}, trace {row.get('trace') or 'none'}"
    return False, f"UNDECIDED ({row['status'].lower()})"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build", type=Path, default=REPO / "build" / "formal")
    parser.add_argument("--skip-twins", action="store_true")
    args = parser.parse_args()
    build = args.build.resolve()
    build.mkdir(parents=True, exist_ok=True)

    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        reports = list(pool.map(lambda item: run_task(item[0], item[1], build), TASKS))

    failed = False
    for report in reports:
        name = f"{report['unit']}.{report['task']}"
        limit = report["options"]["timeout"]
        print(f"formal {name}: {report['status']} in {report['seconds']:.0f} s (limit {limit} s)")
        if report["status"] != "PASS" or report["returncode"] != 0:
            failed = True
            print(f"formal {name}: see {report['log']}")
        if not report["rows"]:
            failed = True
            print(f"formal {name}: no property results found")
        for row in sorted(report["rows"], key=lambda item: property_name(item["name"])):
            passed, text = verdict(report, row)
            failed = failed or not passed
            print(f"formal {name} {property_name(row['name'])}: {text}")
    print(f"formal: proofs took {time.monotonic() - start:.0f} s")

    if not args.skip_twins:
        twins = subprocess.run(
            [sys.executable, str(FORMAL / "twins.py"), "--build", str(build / "twins")],
            capture_output=True,
            text=True,
            check=False,
        )
        (build / "twins.log").write_text(twins.stdout + twins.stderr)
        lines = [line for line in twins.stdout.splitlines() if line.startswith("twins ")]
        for line in lines:
            print(f"formal {line}")
        if twins.returncode != 0 or not lines:
            failed = True
            print(f"formal twins: failed, see {build / 'twins.log'}")

    print(f"formal: total {time.monotonic() - start:.0f} s, {'FAIL' if failed else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
