#!/usr/bin/env bash
# make pnr: each unit of um_link through the OpenROAD flow, with its SRAM macros
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
build=${UM_PNR_BUILD:-$root/build/pnr}
syn_build=${UM_SYN_BUILD:-$root/build/syn}
filelist=$(realpath -m "${UM_FILELIST:-$root/rtl/um_link.f}")
flow_home=${FLOW_HOME:-/opt/orfs/flow}
pdk_root=${PDK_ROOT:-/opt/pdk}
units=${UM_PNR_UNITS:-um_msg_packer um_sequencer um_tx_lanes um_rx_aligner um_fec_decoder \
um_rx_checker um_replay um_hold_buffer um_msg_unpacker um_link_manager um_registers}
jobs=${UM_PNR_JOBS:-1}
export TMPDIR=/tmp

fail() {
  echo "ERROR: $*" >&2
  exit 1
}

for tool in yosys openroad klayout; do
  command -v $tool >/dev/null || fail "$tool not found on PATH"
done
[ -f "$filelist" ] || fail "$filelist not found"
mkdir -p "$build" "$syn_build"

sram_lib=$pdk_root/ihp-sg13g2/libs.ref/sg13g2_sram/lib
cell_lib=$flow_home/platforms/ihp-sg13g2/lib
slow_libs="$cell_lib/sg13g2_stdcell_slow_1p08V_125C.lib"
fast_libs="$cell_lib/sg13g2_stdcell_fast_1p32V_m40C.lib"
for macro in RM_IHPSG13_1P_256x64_c2_bm_bist RM_IHPSG13_2P_256x32_c2_bm_bist; do
  slow_libs+=" $sram_lib/${macro}_slow_1p08V_125C.lib"
  fast_libs+=" $sram_lib/${macro}_fast_1p32V_m55C.lib"
done

# Whole instance
# UM_PNR_UNITS=um_link takes the whole instance with its macros through
# floorplan and global placement only. It starts from the database of make
# synth, which the flow is told never to remake, so nothing is synthesized
# again here. That database must be newer than the sources, but config.mk is
# not compared because its layout settings change without a new netlist.
if [ "$units" = um_link ]; then
  work=$build/um_link
  dirs=ihp-sg13g2/um_link/base
  results=$work/results/$dirs
  synth_results=$syn_build/results/$dirs
  for file in 1_synth.odb 1_synth.sdc; do
    [ -f "$synth_results/$file" ] || fail "no $file in $synth_results, run make synth first"
  done
  sources=("$filelist" "$root/syn/canonicalize.tcl" "$root/syn/constraint.sdc")
  while read -r source; do
    sources+=("$(realpath -m "$(dirname "$filelist")/$source")")
  done < <(awk '!/^[[:space:]]*($|\/\/|#)/ {print $1}' "$filelist")
  for source in "${sources[@]}"; do
    [ "$source" -ot "$synth_results/1_synth.odb" ] \
      || fail "$synth_results/1_synth.odb is older than $source, run make synth first"
  done

  # A new netlist starts the layout from scratch
  if ! cmp -s "$synth_results/1_synth.odb" "$results/1_synth.odb"; then
    rm -rf "$work"
  fi
  mkdir -p "$results"
  cp -p "$synth_results"/1_synth.{odb,sdc} "$results/"
  rm -f "$work/pnr_report.txt"

  echo "pnr: um_link to global placement, log $work/flow.log"
  timeout 21600 make -f "$flow_home/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    UM_FILELIST="$filelist" WORK_HOME="$work" -o "$results/1_synth.odb" \
    -o "$results/1_synth.sdc" "$results/3_3_place_gp.odb" >"$work/flow.log" 2>&1 \
    || { tail -30 "$work/flow.log" >&2; fail "layout flow failed, see $work/flow.log"; }
  if ls "$work/logs/$dirs"/1_* >/dev/null 2>&1; then
    fail "the flow ran synthesis again, see $work/flow.log"
  fi
  for log in "$work/logs/$dirs"/[23]_*.log; do
    echo "pnr: $(basename "$log" .log) $(grep -h '^Elapsed time' "$log")"
  done

  UM_STAGE=place UM_RESULTS=$results UM_SDC=$results/2_floorplan.sdc \
    UM_SET_RC=$flow_home/platforms/ihp-sg13g2/setRC.tcl UM_SLOW_LIBS=$slow_libs \
    UM_FAST_LIBS=$fast_libs UM_PNR_REPORT=$work/pnr_report.txt \
    timeout 3600 openroad -no_splash -exit "$root/syn/pnr_check.tcl" >"$work/check.log" 2>&1 \
    || fail "checks failed to run, see $work/check.log"
  grep -q '^PLACE ' "$work/pnr_report.txt" || fail "no verdict in $work/pnr_report.txt"
  cat "$work/pnr_report.txt"
  grep -q '^PLACE PASS' "$work/pnr_report.txt"
  exit
fi

# The SDC that config.mk gives a unit, read again by the checks once its ports are referenced
unit_sdc() {
  make -s --no-print-directory -f "$root/syn/config.mk" \
    --eval 'um_print_sdc: ; @echo $(SDC_FILE)' UM_FILELIST="$filelist" UM_UNIT="$1" um_print_sdc
}

# One unit from floorplan to final report, then its checks
lay_out_unit() {
  local unit=$1
  local work=$build/$unit
  local dirs=ihp-sg13g2/$unit/base
  local sdc_file
  sdc_file=$(unit_sdc "$unit") || sdc_file=
  mkdir -p "$work"
  rm -f "$work/pnr_report.txt"
  if [ "${UM_PNR_CHECK_ONLY:-0}" = 1 ]; then
    # The checks alone, on a finished layout, at the constraint files of this tree
    echo "pnr: $unit checks only, on $work"
    [ -f "$work/results/$dirs/6_final.odb" ] \
      || echo "PNR FAIL $unit: no finished layout in $work" >"$work/pnr_report.txt"
  else
    echo "pnr: $unit started, log $work/flow.log"
    /usr/bin/time -v -o "$work/time.txt" timeout 28800 make -f "$flow_home/Makefile" \
      DESIGN_CONFIG="$root/syn/config.mk" UM_FILELIST="$filelist" UM_UNIT="$unit" \
      WORK_HOME="$work" finish >"$work/flow.log" 2>&1 \
      || echo "PNR FAIL $unit: layout flow failed, see $work/flow.log" >"$work/pnr_report.txt"
  fi
  if [ -f "$work/pnr_report.txt" ]; then
    :
  elif [ ! -f "$sdc_file" ]; then
    echo "PNR FAIL $unit: no SDC file from config.mk" >"$work/pnr_report.txt"
  elif ! SDC_FILE=$sdc_file UM_RESULTS=$work/results/$dirs UM_DRC_REPORT=$work/reports/$dirs/5_route_drc.rpt \
    UM_ROUTE_LOG=$work/logs/$dirs/5_2_route.log UM_SDC=$work/results/$dirs/6_final.sdc \
    UM_SLOW_LIBS=$slow_libs UM_FAST_LIBS=$fast_libs UM_PNR_REPORT=$work/pnr_report.txt \
    UM_UNIT=$unit timeout 1800 openroad -no_splash -exit "$root/syn/pnr_check.tcl" \
    >"$work/check.log" 2>&1; then
    echo "PNR FAIL $unit: checks failed to run, see $work/check.log" >"$work/pnr_report.txt"
  fi
  [ -f "$work/pnr_report.txt" ] || echo "PNR FAIL $unit: no report" >"$work/pnr_report.txt"
  [ "${UM_PNR_CHECK_ONLY:-0}" = 1 ] || grep -h -E 'Maximum resident|Elapsed \(wall' "$work/time.txt" 2>/dev/null \
    | sed 's/^[[:space:]]*/pnr: '"$unit"' /' || true
  tail -1 "$work/pnr_report.txt"
}
export -f lay_out_unit unit_sdc
export build root flow_home filelist slow_libs fast_libs

echo $units | tr ' ' '\n' | xargs -P "$jobs" -I{} bash -c 'lay_out_unit {}'

# Summary
summary=$build/pnr_summary.txt
: >"$summary"
for unit in $units; do
  cat "$build/$unit/pnr_report.txt" >>"$summary"
  echo >>"$summary"
done
cat "$summary"
failed=$(grep -c '^PNR FAIL' "$summary" || true)
passed=$(grep -c '^PNR PASS' "$summary" || true)
echo "pnr: $passed units passed, $failed failed, summary $summary"
[ "$failed" -eq 0 ] && [ "$passed" -eq "$(echo $units | wc -w)" ]
