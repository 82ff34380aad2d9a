#!/usr/bin/env python3
"""Runs the SymbiYosys tasks of the replay, hold, crossing FIFO and port flush proofs, one line per
property."""

import argparse
import csv
import io
import json
import os
import re
import signal
import subprocess
import sys
import time
from collections import Counter
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

FORMAL = Path(__file__).resolve().parent
REPO = FORMAL.parent

# Longest first, so that the workers finish close together
TASKS = [
    ("port_flush", "order_run_bmc"),
    ("replay", "data_unit"),
    ("replay", "data"),
    ("hold", "bmc"),
    ("hold", "prove"),
    ("replay", "cover"),
    ("hold", "cover"),
    ("replay", "progress"),
    ("replay", "control"),
    ("async_fifo", "ingress_cover"),
    ("async_fifo", "egress_cover"),
    ("async_fifo", "ingress"),
    ("async_fifo", "egress"),
    ("port_flush", "order_bmc"),
    ("port_flush", "ingress_bmc"),
    ("port_flush", "egress_bmc"),
]

# The whole step, proofs and twins, must end within this many seconds
STEP_LIMIT = 840

STATUSES = {"PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT"}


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
    for prefix in (
        "u_dut.u_buffer.u_buffer_lemmas.",
        "u_dut.u_buffer_lemmas.",
        "u_dut.u_replay_lemmas.",
        "g_data_lemmas.u_data_lemmas.",
        "u_data_lemmas.",
        "u_props.g_control.",
        "u_props.g_data.",
        "u_props.g_progress.",
        "u_props.g_lemmas.",
        "u_props.g_controller_lemmas.",
        "u_props.",
        "g_lemmas.",
    ):
        name = name.replace(prefix, "")
    return name


def declared_properties(workdir):
    """Assertions and covers of the task's model, counted from the design SymbiYosys wrote."""
    counts = Counter()
    design = workdir / "model" / "design.json"
    if not design.is_file():
        return None
    for module in json.loads(design.read_text()).get("modules", []):
        for sort in module.get("cell_sorts", []):
            for cell in sort.get("cells", []):
                if sort["type"] == "$check":
                    counts[cell["parameters"].get("FLAVOR")] += 1
                elif sort["type"] in ("$assert", "$cover"):
                    counts[sort["type"][1:]] += 1
    return counts


def session_members(session):
    """Processes of one session. sby puts each solver in a process group of its own."""
    members = []
    for entry in Path("/proc").iterdir():
        if not entry.name.isdigit():
            continue
        try:
            stat = (entry / "stat").read_text()
        except OSError:
            continue
        fields = stat[stat.rindex(")") + 2 :].split()
        if int(fields[3]) == session and fields[0] != "Z":
            members.append(int(entry.name))
    return members


def stop_session(session):
    for number in (signal.SIGTERM, signal.SIGKILL):
        for member in session_members(session):
            try:
                os.kill(member, number)
            except ProcessLookupError:
                pass
        deadline = time.monotonic() + 15
        while session_members(session) and time.monotonic() < deadline:
            time.sleep(0.5)


def run_group(command, log, seconds):
    """Runs one command in a session of its own, stopped with all of it at the step's limit."""
    with open(log, "w", encoding="utf-8") as handle:
        process = subprocess.Popen(
            command, cwd=FORMAL, stdout=handle, stderr=subprocess.STDOUT, start_new_session=True
        )
        try:
            return process.wait(timeout=max(seconds, 1)), False
        except subprocess.TimeoutExpired:
            stop_session(process.pid)
            process.wait()
            return process.returncode, True


def run_task(unit, task, build, deadline):
    sby_file = FORMAL / f"{unit}.sby"
    workdir = build / f"{unit}_{task}"
    options = task_options(sby_file, task)
    log = build / f"{unit}_{task}.log"
    start = time.monotonic()
    returncode, stopped = run_group(
        ["sby", "-f", "-d", str(workdir), str(sby_file), task], log, deadline - start
    )
    seconds = time.monotonic() - start
    status_file = workdir / "status"
    status = status_file.read_text().split()[0] if status_file.is_file() else "ERROR"
    if stopped:
        status = "TIMEOUT"
    rows = []
    unparsed = []
    listing = subprocess.run(
        ["sby", "--statusfmt", "csv", "--latest", str(workdir)],
        capture_output=True,
        text=True,
        check=False,
    )
    for row in csv.DictReader(io.StringIO(listing.stdout)):
        if row.get("kind") in ("ASSERT", "COVER") and row.get("name") and row.get("status") in STATUSES:
            rows.append(row)
        else:
            unparsed.append(",".join(str(value) for value in row.values()))
    return {
        "unit": unit,
        "task": task,
        "options": options,
        "seconds": seconds,
        "status": status,
        "stopped": stopped,
        "returncode": returncode,
        "rows": rows,
        "unparsed": unparsed,
        "declared": declared_properties(workdir),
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
        if engine.startswith("smtbmc"):
            return True, f"proved by k-induction at depth {options['depth']} ({engine})"
        return True, f"proved ({engine})"
    if row["status"] == "FAIL":
        trace = row.get("trace") or "none"
        if "induct" in trace:
            return False, f"NOT INDUCTIVE at depth {options['depth']}, induction trace {trace}"
        return False, f"FAILED at step {row.get('depth') or '?'}, trace {trace}"
    return False, f"UNDECIDED ({row['status'].lower()})"


def check_report(report):
    """Task-level failures: status, return code, time-out, and results that do not add up."""
    problems = []
    if report["stopped"]:
        problems.append("stopped at the limit of the whole step")
    if report["status"] != "PASS" or report["returncode"] != 0:
        problems.append(f"status {report['status']}, return code {report['returncode']}")
    for line in report["unparsed"]:
        problems.append(f"unparsed status line: {line}")
    kind = "COVER" if report["options"]["mode"] == "cover" else "ASSERT"
    reported = sum(1 for row in report["rows"] if row["kind"] == kind)
    declared = report["declared"]
    if declared is None:
        problems.append("no model to count the properties in")
    elif reported == 0 or reported != declared[kind.lower()]:
        problems.append(f"{reported} {kind.lower()} results for {declared[kind.lower()]} declared")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build", type=Path, default=REPO / "build" / "formal")
    parser.add_argument("--skip-twins", action="store_true")
    parser.add_argument("--step-limit", type=int, default=STEP_LIMIT)
    parser.add_argument("--task", action="append", help="unit.task to run, all when not given")
    args = parser.parse_args()
    tasks = TASKS
    if args.task:
        tasks = [item for item in TASKS if f"{item[0]}.{item[1]}" in args.task]
        unknown = set(args.task) - {f"{unit}.{task}" for unit, task in tasks}
        if unknown:
            parser.error(f"unknown tasks: {', '.join(sorted(unknown))}")
    build = args.build.resolve()
    build.mkdir(parents=True, exist_ok=True)

    start = time.monotonic()
    deadline = start + args.step_limit
    with ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        reports = list(
            pool.map(lambda item: run_task(item[0], item[1], build, deadline), tasks)
        )

    failed = False
    for report in reports:
        name = f"{report['unit']}.{report['task']}"
        seconds = report["seconds"]
        limit = report["options"]["timeout"]
        print(f"formal {name}: {report['status']} in {seconds:.0f} s (limit {limit} s)")
        for problem in check_report(report):
            failed = True
            print(f"formal {name}: {problem}, see {report['log']}")
        for row in sorted(report["rows"], key=lambda item: property_name(item["name"])):
            passed, text = verdict(report, row)
            failed = failed or not passed
            print(f"formal {name} {property_name(row['name'])}: {text}, task {seconds:.0f} s")
    print(f"formal: proofs took {time.monotonic() - start:.0f} s with {args.jobs} jobs")

    if not args.skip_twins:
        twins_log = build / "twins.log"
        returncode, stopped = run_group(
            [sys.executable, str(FORMAL / "twins.py"), "--build", str(build / "twins")],
            twins_log,
            deadline - time.monotonic(),
        )
        lines = [
            line
            for line in twins_log.read_text(errors="replace").splitlines()
            if line.startswith("twins ")
        ]
        for line in lines:
            print(f"formal {line}")
        if returncode != 0 or stopped or not lines:
            failed = True
            reason = "stopped at the limit of the whole step" if stopped else "failed"
            print(f"formal twins: {reason}, see {twins_log}")

    print(f"formal: total {time.monotonic() - start:.0f} s, {'FAIL' if failed else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
