#!/usr/bin/env python3
"""Merge the coverage runs and report line, branch and cover-point figures of rtl/."""

import argparse
import fnmatch
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parent.parent.parent
RTL = REPO_ROOT / "rtl"
HERE = Path(__file__).resolve().parent
COVER_POINTS = HERE / "um_cover_points.sv"
EXCLUSIONS = HERE / "exclusions.txt"
WORK = REPO_ROOT / "build" / "coverage"
BASELINE_DIR = WORK / "baseline"
BASELINE = WORK / "baseline.dat"
MERGED = WORK / "merged.dat"
TARGET = 90.0
SHOWN_MISSES = 40


def design_sources():
    """The shipped design as the top-level tests build it."""
    filelist = RTL / "um_link.f"
    if filelist.is_file():
        return ["-F", str(filelist)]
    units = sorted(p for p in RTL.glob("*/*.sv") if p.parent.name not in ("if", "lib"))
    packages = [p for p in units if p.name.endswith("_pkg.sv")]
    files = [RTL / "um_pkg.sv"] + packages + sorted((RTL / "if").glob("*.sv"))
    files += sorted((RTL / "lib").glob("*.sv"))
    files += [p for p in units if p not in packages] + [RTL / "um_link.sv"]
    return [str(p) for p in files]


def build_baseline():
    """Every coverage point of um_link with its cover points, all at zero."""
    BASELINE_DIR.mkdir(parents=True, exist_ok=True)
    command = [
        "verilator", "--binary", "--coverage-line", "--coverage-user", "--assert",
        "-Wno-fatal", "-Wno-MULTIDRIVEN", "-CFLAGS", "-O0", "-j", "4",
        "-Mdir", str(BASELINE_DIR), "--top-module", "um_link",
    ] + design_sources() + [str(COVER_POINTS)]
    log = WORK / "baseline.log"
    with open(log, "w", encoding="utf-8") as output:
        built = subprocess.run(command, stdout=output, stderr=subprocess.STDOUT, timeout=1200)
        if built.returncode:
            sys.exit(f"coverage: FAIL, the baseline build failed, see {log}")
        # The model runs no cycle and writes every point with its count at zero
        run = [str(BASELINE_DIR / "Vum_link"), f"+verilator+coverage+file+{BASELINE}"]
        if subprocess.run(run, stdout=output, stderr=subprocess.STDOUT, timeout=60).returncode:
            sys.exit(f"coverage: FAIL, the baseline model did not run, see {log}")


def parse(path, spans=None):
    """Counts by point, summed over instances: (file, line, column, type, comment) -> count.

    `spans`, when given, collects the source lines of each point's statements.
    """
    counts = defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if text.startswith("#") or not text.strip():
            continue
        match = pattern.match(text)
        if not match:
            sys.exit(f"coverage: FAIL, {path}:{number} does not parse")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        name = os.path.relpath(os.path.abspath(fields["f"]), REPO_ROOT)
        key = (name, int(fields["l"]), int(fields["n"]), fields["t"], fields["o"])
        counts[key] += int(match.group(2))
        if spans is not None:
            spans[key] = span_lines(fields.get("S", fields["l"]))
    return counts


def span_lines(text):
    lines = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return lines


class Rule:
    """One exclusion: a file and line range, or a pattern on the last line of an arm."""

    def __init__(self, where, reason):
        self.where = where
        self.reason = reason
        self.used = 0
        self.pattern = None
        if where.startswith("arm "):
            self.pattern = re.compile(where[4:].strip().strip("/"))
            return
        self.path, _, lines = where.partition(":")
        first, _, last = lines.partition("-")
        self.low = int(first) if first else 0
        self.high = int(last) if last else (self.low if first else sys.maxsize)

    def matches(self, name, line, comment, span, sources):
        if self.pattern is None:
            return fnmatch.fnmatch(name, self.path) and self.low <= line <= self.high
        if comment == "block":
            return False
        text = sources.setdefault(name, (REPO_ROOT / name).read_text().splitlines())
        last = span[-1]
        return last <= len(text) and bool(self.pattern.search(text[last - 1]))


def read_exclusions():
    rules = []
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        where, _, reason = (part.strip() for part in text.partition("|"))
        if not reason:
            sys.exit(f"coverage: FAIL, exclusion at {EXCLUSIONS.name}:{number} has no reason")
        rules.append(Rule(where, reason))
    return rules


def excluded(rules, name, line, comment, span, sources):
    for rule in rules:
        if rule.matches(name, line, comment, span, sources):
            rule.used += 1
            return True
    return False


def unit_of(name):
    parts = Path(name).parts
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--baseline", action="store_true", help="only build the baseline")
    parser.add_argument("--unit-only", action="store_true", help="leave out the top-level runs")
    arguments = parser.parse_args()

    WORK.mkdir(parents=True, exist_ok=True)
    inputs = list(RTL.glob("**/*.sv")) + [COVER_POINTS]
    stale = not BASELINE.is_file() or any(
        path.stat().st_mtime > BASELINE.stat().st_mtime for path in inputs)
    if arguments.baseline or stale:
        print("coverage: building the baseline", file=sys.stderr)
        build_baseline()
        if arguments.baseline:
            return 0

    unit_runs = sorted(WORK.glob("*.dat"))
    unit_runs = [p for p in unit_runs if p not in (BASELINE, MERGED)]
    top_runs = [] if arguments.unit_only else sorted((WORK / "sim").glob("**/coverage.dat"))
    runs = unit_runs + top_runs
    if not runs:
        print("coverage: FAIL, no test wrote coverage (run with UM_COVERAGE=1)")
        return 1
    # The baseline only names the points: its one evaluation at time zero counts as a hit
    merge = ["verilator_coverage", "--write", str(MERGED)] + [str(p) for p in runs]
    subprocess.run(merge, check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(WORK / "annotated"), str(MERGED)],
                   check=True, stdout=subprocess.DEVNULL)

    spans = {}
    baseline = parse(BASELINE, spans)
    merged = parse(MERGED)
    rules = read_exclusions()
    sources = {}
    rtl_prefix = "rtl" + os.sep
    totals = defaultdict(lambda: [0, 0, 0, 0])
    misses = []
    cover_points = {}
    for key in sorted(baseline):
        name, line, _, kind, comment = key
        count = merged[key]
        if kind == "user":
            if name == os.path.relpath(COVER_POINTS, REPO_ROOT):
                cover_points[comment] = cover_points.get(comment, 0) + count
            continue
        if not name.startswith(rtl_prefix) or kind not in ("line", "branch"):
            continue
        if excluded(rules, name, line, comment, spans[key], sources):
            continue
        slot = 0 if kind == "line" else 2
        for unit in (unit_of(name), "total"):
            totals[unit][slot] += count > 0
            totals[unit][slot + 1] += 1
        if not count:
            misses.append(f"{name}:{line} {kind} {comment}")

    failures = []
    print(f"coverage: {len(unit_runs)} unit runs and {len(top_runs)} top-level runs merged")
    print(f"{'unit':14} {'lines':>15} {'branches':>15}")
    for unit in sorted(u for u in totals if u != "total") + ["total"]:
        lines_hit, lines, branches_hit, branches = totals[unit]
        print(f"{unit:14} {lines_hit:5}/{lines:<4} {percent(lines_hit, lines):5.1f}% "
              f"{branches_hit:5}/{branches:<4} {percent(branches_hit, branches):5.1f}%")
    for rule in rules:
        print(f"exclusion {rule.where}: {rule.used} points ({rule.reason})")
        if not rule.used:
            failures.append(f"exclusion {rule.where} matches nothing")

    (WORK / "missed.txt").write_text("\n".join(misses) + "\n")
    missed_points = sorted(name for name, count in cover_points.items() if not count)
    print(f"cover points: {len(cover_points) - len(missed_points)} of {len(cover_points)} hit")
    for name in sorted(cover_points):
        print(f"  {name:24} {cover_points[name]}")

    lines_hit, lines, branches_hit, branches = totals["total"]
    if percent(lines_hit, lines) < TARGET or percent(branches_hit, branches) < TARGET:
        failures.append(f"line or branch coverage below {TARGET:.0f}%")
    if not cover_points:
        failures.append("no cover point found in the baseline")
    if missed_points:
        failures.append(f"cover points never hit: {', '.join(missed_points)}")
    if misses:
        print(f"missed points ({len(misses)}, all in {WORK / 'missed.txt'}, "
              f"annotated sources in {WORK / 'annotated'}):")
        for miss in misses[:SHOWN_MISSES]:
            print(f"  {miss}")
    if failures:
        for failure in failures:
            print(f"coverage: FAIL, {failure}")
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
