#!/usr/bin/env bash
# make synth: OpenROAD flow synthesis, slow-corner STA and the gate-level reset check
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
build=${UM_SYN_BUILD:-$root/build/syn}
filelist=$(realpath -m "${UM_FILELIST:-$root/rtl/um_link.f}")
flow_home=${FLOW_HOME:-/opt/orfs/flow}
pdk_root=${PDK_ROOT:-/opt/pdk}
top=um_link
export TMPDIR=/tmp

fail() {
  echo "ERROR: $*" >&2
  exit 1
}

for tool in yosys openroad iverilog vvp python3; do
  command -v $tool >/dev/null || fail "$tool not found on PATH"
done
[ -f "$filelist" ] || fail "$filelist not found"
[ -f "$flow_home/Makefile" ] || fail "OpenROAD flow not found in $flow_home"

sram_dir=$pdk_root/ihp-sg13g2/libs.ref/sg13g2_sram
cell_dir=$pdk_root/ihp-sg13g2/libs.ref/sg13g2_stdcell
slow_libs="$flow_home/platforms/ihp-sg13g2/lib/sg13g2_stdcell_slow_1p08V_125C.lib"
for macro in RM_IHPSG13_1P_256x64_c2_bm_bist RM_IHPSG13_2P_256x32_c2_bm_bist; do
  slow_libs+=" $sram_dir/lib/${macro}_slow_1p08V_125C.lib"
done

mkdir -p "$build"
report=$build/synth_report.txt
flow_dirs=ihp-sg13g2/$top/base
netlist=$build/results/$flow_dirs/1_2_yosys.v
stat=$build/reports/$flow_dirs/synth_stat.txt
memories=$build/results/$flow_dirs/mem.json
status=0

# Synthesis
# UM_SYN_REUSE=1 times and reports the netlist already in the build folder
# instead, and refuses one that is older than any source or flow setting.
if [ "${UM_SYN_REUSE:-0}" = 1 ]; then
  [ -f "$netlist" ] && [ -f "$stat" ] && [ -f "$memories" ] \
    || fail "UM_SYN_REUSE=1 but $build holds no complete synthesis result"
  sources=("$filelist" "$root/syn/config.mk" "$root/syn/canonicalize.tcl" "$root/syn/constraint.sdc")
  while read -r source; do
    sources+=("$(realpath -m "$(dirname "$filelist")/$source")")
  done < <(awk '!/^[[:space:]]*($|\/\/|#)/ {print $1}' "$filelist")
  for source in "${sources[@]}"; do
    [ -f "$source" ] || fail "$source not found"
    [ "$source" -ot "$netlist" ] || fail "$netlist is older than $source, synthesize again"
  done
  echo "synth: reusing $netlist"
else
  echo "synth: yosys through the OpenROAD flow, log $build/flow.log"
  timeout "${UM_SYN_LIMIT:-5400}" make -f "$flow_home/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    WORK_HOME="$build" UM_FILELIST="$filelist" synth >"$build/flow.log" 2>&1 \
    || { tail -30 "$build/flow.log" >&2; fail "flow synthesis failed"; }
  [ -f "$netlist" ] && [ -f "$stat" ] || fail "synthesis left no netlist or statistics"
fi

# Writable arrays over 4,096 bits belong in the RAM wrappers
python3 - "$memories" <<'PYTHON' || fail "writable memory over 4,096 bits"
import json, sys

def value(text):
    return int(text, 2) if isinstance(text, str) else int(text)

design = json.load(open(sys.argv[1]))
large = []
for module in design["modules"].values():
    for name, cell in module.get("cells", {}).items():
        if cell["type"].startswith("$mem"):
            parameters = cell["parameters"]
            bits = value(parameters["SIZE"]) * value(parameters["WIDTH"])
            if value(parameters["WR_PORTS"]) > 0 and bits > 4096:
                large.append(f"{name}: {bits} bits")
print("\n".join(large))
sys.exit(1 if large else 0)
PYTHON

# Cells and area
{
  echo "Umangite-LL synthesis report ($top, IHP SG13G2, 12.5 ns)"
  echo "file list $filelist"
  echo
  echo "== Cells and area =="
  python3 - "$stat" <<'PYTHON' || fail "could not read cell counts and area from $stat"
import re, sys

modules = {}
module = None
for line in open(sys.argv[1]):
    header = re.match(r"=== (.+?) ===", line)
    if header:
        module = None if header.group(1) == "design hierarchy" else header.group(1)
        if module:
            modules[module] = {"cells": 0, "buffers": 0, "flops": 0, "macros": 0, "area": None}
        continue
    if module is None:
        continue
    row = re.match(r"\s+(\d+)\s+\S+\s+(sg13g2_\w+|RM_IHPSG13_\w+)\s*$", line)
    if row:
        count, cell = int(row.group(1)), row.group(2)
        modules[module]["cells"] += count
        if cell.startswith("sg13g2_buf_"):
            modules[module]["buffers"] += count
        if cell.startswith(("sg13g2_dfr", "sg13g2_sdf")):
            modules[module]["flops"] += count
        if cell.startswith("RM_IHPSG13_"):
            modules[module]["macros"] += count
    area = re.match(r"\s+Chip area for module '\\(\S+)': ([0-9.]+)", line)
    if area:
        modules[area.group(1)]["area"] = float(area.group(2))

if not modules or any(entry["area"] is None for entry in modules.values()):
    sys.exit("no per-module cells or area in the statistics")
columns = "{:<18} {:>8} {:>8} {:>8} {:>8} {:>7} {:>11}"
print(columns.format("unit", "cells", "buffers", "logic", "flops", "macros", "area/um2"))
total = {"cells": 0, "buffers": 0, "flops": 0, "macros": 0, "area": 0.0}
for name in sorted(modules, key=lambda name: (name == "um_link", name)):
    entry = modules[name]
    label = "(top level)" if name == "um_link" else name
    print(columns.format(label, entry["cells"], entry["buffers"], entry["cells"] - entry["buffers"],
                         entry["flops"], entry["macros"], f"{entry['area']:.0f}"))
    for key in total:
        total[key] += entry[key]
print(columns.format("total", total["cells"], total["buffers"], total["cells"] - total["buffers"],
                     total["flops"], total["macros"], f"{total['area']:.0f}"))
PYTHON
  echo
} >"$report"

# Flop arrays over 1,000 bits
# Yosys names each flop after its register bit with a suffix for the flop type
# (u_deskew.history_word[3][503]$_DFFE_PP_). The few it numbers instead are
# named by the net on their Q pin.
{
  echo "== Flop arrays over 1,000 bits =="
  python3 - "$netlist" <<'PYTHON' || fail "could not group the flops of $netlist by register"
import re, sys
from collections import Counter

def register(name):
    name = name.strip().lstrip("\\").split("$")[0]
    return re.sub(r"(\s*\[\d+\])+$", "", name).strip()

groups = Counter()
flops = 0
module = None
numbered = False
for line in open(sys.argv[1]):
    header = re.match(r"module (\S+?)\(", line)
    if header:
        module = header.group(1)
        continue
    flop = re.match(r"\s+sg13g2_(?:dfr|sdf)\w*\s+(\S+)\s*\($", line)
    if flop:
        flops += 1
        numbered = re.fullmatch(r"_\d+_", flop.group(1)) is not None
        if not numbered:
            groups[(module, register(flop.group(1)))] += 1
        continue
    if numbered:
        pin = re.match(r"\s+\.Q\((.+)\),?\s*$", line)
        if pin:
            net = register(pin.group(1))
            groups[(module, "(unnamed)" if re.fullmatch(r"_\d+_", net) else net)] += 1
            numbered = False
        elif line.strip().startswith(");"):
            sys.exit(f"flop without a Q pin in {module}")

if not flops or sum(groups.values()) != flops:
    sys.exit("flops in the netlist could not be grouped by register")
columns = "{:<18} {:>7}  {}"
print(columns.format("unit", "bits", "register"))
large = sorted(((bits, module, name) for (module, name), bits in groups.items() if bits > 1000), reverse=True)
for bits, module, name in large:
    print(columns.format(module, bits, name))
print(f"{len(large)} arrays over 1,000 bits hold {sum(entry[0] for entry in large)} of {flops} flops")
PYTHON
  echo
} >>"$report"

# Static timing
echo "synth: slow-corner timing, log $build/sta.log"
platform=$flow_home/platforms/ihp-sg13g2
lefs="$platform/lef/sg13g2_tech.lef $platform/lef/sg13g2_stdcell.lef"
for macro in RM_IHPSG13_1P_256x64_c2_bm_bist RM_IHPSG13_2P_256x32_c2_bm_bist; do
  lefs+=" $sram_dir/lef/$macro.lef"
done
rm -f "$build/timing.txt"
UM_NETLIST=$netlist UM_SDC=$root/syn/constraint.sdc UM_LEF=$lefs UM_LIBERTY=$slow_libs \
  UM_DONT_USE="sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2" UM_TOP=$top \
  UM_TIMING_REPORT=$build/timing.txt timeout 3000 openroad -no_splash -threads 4 \
  -exit "$root/syn/sta.tcl" >"$build/sta.log" 2>&1 \
  || { tail -20 "$build/sta.log" >&2; fail "timing analysis failed"; }
grep -E '^\[?ERROR' "$build/sta.log" && fail "timing analysis reported errors"
cat "$build/timing.txt" >>"$report"

# Gate-level reset check
echo "synth: Icarus gate-level reset check, log $build/gate.log"
gate_models=(
  "$cell_dir/verilog/sg13g2_udp.v"
  "$cell_dir/verilog/sg13g2_stdcell.v"
  "$sram_dir/verilog/RM_IHPSG13_1P_256x64_c2_bm_bist.v"
  "$sram_dir/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v"
  "$sram_dir/verilog/RM_IHPSG13_2P_256x32_c2_bm_bist.v"
  "$sram_dir/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v"
)
{
  timeout 600 iverilog -g2012 -gno-specify -DFUNCTIONAL -o "$build/gate.vvp" -s um_gate_tb \
    "$root/syn/gate_sim/um_gate_tb.sv" "$netlist" "${gate_models[@]}" \
    && timeout 600 vvp -n "$build/gate.vvp"
} >"$build/gate.log" 2>&1 || true
{
  echo "== Gate-level reset check =="
  grep -E '^(GATE|FAIL)' "$build/gate.log" || echo "GATE FAIL: no result, see $build/gate.log"
  echo
} >>"$report"

# Every section present, timing met and the reset check passed
for section in "Cells and area" "Flop arrays over 1,000 bits" "Setup summary" \
  "Worst setup slack per unit" "Ten worst setup paths" "Unit-to-unit paths" \
  "Gate-level reset check"; do
  grep -q "^== $section ==" "$report" || { echo "ERROR: report section '$section' missing" >&2; status=1; }
done
worst=$(awk '/^worst slack/ {print $3}' "$report")
[ -n "$worst" ] || { echo "ERROR: no worst slack in the report" >&2; status=1; }
if [ -n "$worst" ] && awk -v slack="$worst" 'BEGIN {exit !(slack < 0)}'; then
  echo "ERROR: negative setup slack $worst ns at the slow corner" >&2
  status=1
fi
grep -q '^GATE PASS' "$report" || { echo "ERROR: gate-level reset check failed" >&2; status=1; }

cat "$report"
echo "synth: report $report"
exit $status
