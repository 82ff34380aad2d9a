#!/bin/sh
# Generate, compile and run every protocol model, 1800 s limit each.
set -u
top=$(cd "$(dirname "$0")/.." && pwd)
build=$top/build/model
mkdir -p "$build"
status=0

# name, source, then sed expressions that set the run's constants
run() {
  name=$1
  src=$2
  shift 2
  if ! sed "$@" "$src" > "$build/$name.m" || ! [ -s "$build/$name.m" ]; then
    echo "$name: model source missing or empty"
    status=1
    return
  fi
  if [ "$*" != "-e " ] && cmp -s "$src" "$build/$name.m"; then
    echo "$name: constants not set"
    status=1
    return
  fi
  if ! rumur --deadlock-detection stuck -o "$build/$name.c" "$build/$name.m" \
    || ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread; then
    echo "$name: build failed"
    status=1
    return
  fi

  # Beside layout runs a run's time depends mostly on the share of a core it gets, because
  # rumur's liveness pass after the search runs on one thread. The limit is more than twice the
  # longest time measured there (770 s, the replay run on one core).
  timeout 1800 "$build/$name" > "$build/$name.log" 2>&1
  rc=$?
  summary=$(grep -E "states, .* rules fired" "$build/$name.log" | tail -n 1)
  if [ $rc -eq 0 ] && grep -q "No error found" "$build/$name.log"; then
    echo "$name: pass,$summary"
  else
    echo "$name: FAIL (exit $rc),$summary"
    status=1
  fi
}

run replay "$top/model/replay_link.m" -e ''
run session "$top/model/replay_link.m" \
  -e 's/^  RESETS      : 0;/  RESETS      : 1;/' \
  -e 's/^  FROM_RESET  : false;/  FROM_RESET  : true;/' \
  -e 's/^  LANE_LOSS   : false;/  LANE_LOSS   : true;/' \
  -e 's/^  CORRUPTION  : true;/  CORRUPTION  : false;/' \
  -e 's/^  LOSS        : false;/  LOSS        : true;/' \
  -e 's/^  MESSAGES    : 3;/  MESSAGES    : 2;/'
run pipeline "$top/model/replay_pipeline.m" -e ''
run training "$top/model/lane_training.m" -e ''
run training_lanes "$top/model/lane_training.m" \
  -e 's/^  CHANNEL_LO    : 1;/  CHANNEL_LO    : 15;/' \
  -e 's/^  LANES_LO      : 15;/  LANES_LO      : 1;/' \
  -e 's/^  START_SPREAD  : 8;/  START_SPREAD  : 1;/' \
  -e 's/^  DROP_HI       : 1;/  DROP_HI       : 0;/' \
  -e 's/^  RESTARTS      : 0;/  RESTARTS      : 1;/'
run training_lanes_drop "$top/model/lane_training.m" \
  -e 's/^  CHANNEL_LO    : 1;/  CHANNEL_LO    : 15;/' \
  -e 's/^  LANES_LO      : 15;/  LANES_LO      : 1;/' \
  -e 's/^  START_SPREAD  : 8;/  START_SPREAD  : 1;/' \
  -e 's/^  DROP_LO       : 0;/  DROP_LO       : 1;/' \
  -e 's/^  RESTARTS      : 0;/  RESTARTS      : 1;/'
run port_flush_in "$top/model/port_flush.m" -e ''
run port_flush_out "$top/model/port_flush.m" \
  -e 's/^  INGRESS      : true;/  INGRESS      : false;/'
run port_flush_late_in "$top/model/port_flush.m" \
  -e 's/^  LATE_CLOCK   : false;/  LATE_CLOCK   : true; /'
run port_flush_late_out "$top/model/port_flush.m" \
  -e 's/^  CORE_RESETS  : 3;/  CORE_RESETS  : 2;/' \
  -e 's/^  INGRESS      : true;/  INGRESS      : false;/' \
  -e 's/^  LATE_CLOCK   : false;/  LATE_CLOCK   : true; /'
exit $status
