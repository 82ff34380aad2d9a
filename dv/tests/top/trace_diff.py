#!/usr/bin/env python3
"""Runs test_trace.py on RTL folders and compares their output traces cycle by cycle."""

import argparse
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[3]
TRACE_ROOT = REPO / "build" / "trace"


def label(rtl):
    return re.sub(r"[^A-Za-z0-9]+", "_", str(rtl.parent)).strip("_") or "rtl"


def run(rtl, out, seed):
    """Copies `rtl` (and the checkers beside it, if any) under build/trace and runs the trace test on the
    copy, so the build never lands in the tree being checked. Returns True when the test passed."""
    rtl = rtl.resolve()
    work = TRACE_ROOT / label(rtl)
    snapshot = work / "rtl"
    shutil.rmtree(snapshot, ignore_errors=True)
    shutil.copytree(rtl, snapshot)
    env = dict(os.environ, UM_RTL_ROOT=str(snapshot), UM_TRACE=str(out.resolve()), TMPDIR="/tmp")
    checkers = rtl.parent / "dv" / "checkers"
    if checkers.is_dir():
        shutil.rmtree(work / "checkers", ignore_errors=True)
        shutil.copytree(checkers, work / "checkers")
        env["UM_CHECKERS_DIR"] = str(work / "checkers")
    if seed:
        env["UM_SIM_SEED"] = str(seed)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.unlink(missing_ok=True)
    print(f"trace_diff: running the trace test on {rtl} (copy and build in {work})", flush=True)
    result = subprocess.run(
        [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", "tests/top/test_trace.py"],
        cwd=REPO / "dv",
        env=env,
    )
    passed = result.returncode == 0
    print(f"trace_diff: trace test {'passed' if passed else 'FAILED'} on {rtl}, trace {out}", flush=True)
    return passed


def load(path):
    return [line.rstrip("\n") for line in open(path, encoding="utf-8") if not line.startswith("#")]


def fields(line):
    return dict(item.split("=", 1) for item in line.split())


def compare(first, second):
    """Prints where the two traces differ. Returns True when they are the same."""
    a, b = load(first), load(second)
    differing = [index for index, (x, y) in enumerate(zip(a, b)) if x != y]
    if not differing and len(a) == len(b):
        print(f"trace_diff: identical, {len(a)} cycles ({first} and {second})")
        return True
    print(f"trace_diff: DIFFERENT ({first} and {second})")
    if len(a) != len(b):
        print(f"  lengths differ: {len(a)} and {len(b)} cycles")
    if differing:
        print(f"  {len(differing)} of {min(len(a), len(b))} common cycles differ, the first ones:")
        for index in differing[:10]:
            x, y = fields(a[index]), fields(b[index])
            names = [name for name in x.keys() | y.keys() if x.get(name) != y.get(name)]
            detail = ", ".join(f"{name}: {x.get(name)} / {y.get(name)}" for name in sorted(names))
            print(f"  cycle {x.get('c')}: {detail}")
    return False


def main():
    parser = argparse.ArgumentParser(
        description="Run the trace test on one or two RTL folders (or take saved traces) and compare them."
    )
    parser.add_argument("inputs", nargs="+", type=Path, help="an rtl folder, or a trace file written before")
    parser.add_argument("--out", type=Path, help="trace file for a single rtl folder")
    parser.add_argument("--seed", type=int, default=0, help="simulator seed (the test's own by default)")
    args = parser.parse_args()
    if len(args.inputs) > 2:
        parser.error("at most two inputs")

    traces = []
    failed = False
    for path in args.inputs:
        if path.is_dir():
            out = args.out if args.out and len(args.inputs) == 1 else TRACE_ROOT / f"{label(path.resolve())}.txt"
            failed |= not run(path, out, args.seed)
            path = out
        if not path.is_file():
            print(f"trace_diff: no trace at {path}")
            return 2
        traces.append(path)
    same = compare(*traces) if len(traces) == 2 else True
    if failed:
        return 2
    return 0 if same else 1


if __name__ == "__main__":
    sys.exit(main())
