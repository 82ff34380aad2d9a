#!/usr/bin/env python3
"""Apply each active mutant row to a copy of rtl/ and run the test that should kill it."""

import argparse
import csv
import os
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = Path(__file__).resolve().parent / "mutants.csv"
WORK = REPO_ROOT / "build" / "mutants"
TIMES = WORK / "times.txt"
MAX_WAIVED = 2

# Pool sizing. The rows' process groups peaked at 0.2 to 0.5 GB (pytest, two compilers, then the
# simulation), so a row is given 1 GB and 16 GB holds more rows than these machines have cores.
GIB = 1 << 30
ROW_MEMORY = GIB
MEMORY_BUDGET = 16 * GIB
BUILD_JOBS = 2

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


def memory_total():
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemTotal:"):
            return int(line.split()[1]) * 1024
    return MEMORY_BUDGET


def default_jobs():
    budget = min(MEMORY_BUDGET, memory_total() * 2 // 3)
    return max(1, min(os.cpu_count() or 1, budget // ROW_MEMORY))


class MemoryWatch:
    """Resident memory of every row's process group, sampled once a second."""

    def __init__(self):
        self.sessions = {}
        self.row_peak = {}
        self.total_peak = 0
        self.lock = threading.Lock()
        self.done = threading.Event()
        self.page = os.sysconf("SC_PAGE_SIZE")
        self.thread = threading.Thread(target=self.watch, daemon=True)

    def add(self, session, row_id):
        with self.lock:
            self.sessions[session] = row_id
            self.row_peak.setdefault(row_id, 0)

    def remove(self, session):
        with self.lock:
            self.sessions.pop(session, None)

    def sample(self):
        with self.lock:
            sessions = dict(self.sessions)
        if not sessions:
            return
        used = dict.fromkeys(sessions, 0)
        for entry in os.scandir("/proc"):
            if not entry.name.isdigit():
                continue
            try:
                fields = Path(entry.path, "stat").read_text().rsplit(")", 1)[1].split()
            except OSError:
                continue
            # fields[3] is the session, fields[21] the resident pages
            session = int(fields[3])
            if session in used:
                used[session] += int(fields[21]) * self.page
        with self.lock:
            for session, size in used.items():
                row_id = sessions[session]
                self.row_peak[row_id] = max(self.row_peak.get(row_id, 0), size)
            self.total_peak = max(self.total_peak, sum(used.values()))

    def watch(self):
        while not self.done.wait(1.0):
            self.sample()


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


def run_row(row, timeout, watch):
    folder, problem = prepare(row)
    if folder is None:
        return LINE_GONE, problem

    status = folder / "status.txt"
    log = folder / "pytest.log"
    environment = dict(os.environ)
    environment["UM_RTL_ROOT"] = str(folder / "rtl")
    environment["UM_RUN_STATUS"] = str(status)
    environment["UM_BUILD_JOBS"] = str(BUILD_JOBS)
    environment.pop("UM_COVERAGE", None)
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
        watch.add(process.pid, row["id"])
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return TIMED_OUT, f"over {timeout} s wall clock, see {log}"
        finally:
            watch.remove(process.pid)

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


def last_times():
    times = {}
    if TIMES.is_file():
        for line in TIMES.read_text().splitlines():
            row_id, _, seconds = line.partition(" ")
            times[row_id] = float(seconds)
    return times


def longest_first(rows):
    """Order by the last run's times, else waived rows and whole test files first."""
    last = last_times()

    def cost(row):
        if row["id"] in last:
            return (1, last[row["id"]])
        return (0, bool(row.get("waiver", "").strip()), "::" not in row["test"])

    return sorted(rows, key=cost, reverse=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per row")
    parser.add_argument("--jobs", type=int, default=default_jobs(), help="rows run side by side")
    parser.add_argument("ids", nargs="*", help="run only these rows")
    arguments = parser.parse_args()

    rows = read_table(arguments.table)
    waived = [row["id"] for row in rows if row.get("waiver", "").strip()]
    active = [row for row in rows if row["active"].strip() == "yes"]
    if arguments.ids:
        active = [row for row in active if row["id"] in arguments.ids]
    print(f"mutants: {len(active)} active of {len(rows)} rows in {arguments.table}, "
          f"{arguments.jobs} at a time")
    if len(waived) > MAX_WAIVED:
        print(f"mutants: FAIL, {len(waived)} rows waived, at most {MAX_WAIVED} allowed")
        return 1
    if not active:
        return 0

    WORK.mkdir(parents=True, exist_ok=True)
    watch = MemoryWatch()
    watch.thread.start()
    seconds = {}

    def timed_row(row):
        start = time.monotonic()
        result = run_row(row, arguments.timeout, watch)
        seconds[row["id"]] = time.monotonic() - start
        return row["id"], result

    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        results = dict(pool.map(timed_row, longest_first(active)))
    watch.done.set()
    elapsed = time.monotonic() - start

    times = last_times() | seconds
    TIMES.write_text("".join(f"{row_id} {value:.0f}\n" for row_id, value in sorted(times.items())))
    failures = 0
    for row in active:
        result, detail = results[row["id"]]
        where = f"{row['file']}:{row['line']} {row['operator']}"
        usage = f"{seconds[row['id']]:5.0f} s {watch.row_peak.get(row['id'], 0) / GIB:4.1f} GB"
        print(f"{row['id']:6} {result:18} {usage}  {where}  {detail}".rstrip())
        if result not in (KILLED, WAIVED):
            failures += 1
    killed = sum(1 for result, _ in results.values() if result == KILLED)
    print(f"mutants: {killed} killed, {failures} not killed, of {len(active)}, in {elapsed:.0f} s, "
          f"peak {watch.total_peak / GIB:.1f} GB over all rows")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
