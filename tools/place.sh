#!/usr/bin/env bash
# Synthesis, placement and clock tree of one top with gatesyn and laypnr, timed at both corners
# Usage: tools/place.sh BUILD_DIR TOP
set -uo pipefail

if [ $# -ne 2 ]; then
  echo "usage: $0 BUILD_DIR TOP" >&2
  exit 2
fi
build_dir=$(realpath -m "$1")
unit=$2
tools_dir=$(cd "$(dirname "$0")" && pwd)
project_dir=$(dirname "$tools_dir")
flow_home=${FLOW_HOME:-/opt/orfs/flow}
config=$project_dir/syn/place.mk
work=$build_dir/$unit

for tool in gatesyn laypnr make timeout; do
  command -v $tool >/dev/null || { echo "place: $tool is not installed" >&2; exit 1; }
done
[ -f "$flow_home/Makefile" ] || { echo "place: no flow Makefile in $flow_home" >&2; exit 1; }

# Wall-clock limit of the whole run, in seconds. A step that is still going
# then is stopped, and the summary fails on its missing reports.
limit=${PLACE_TIMEOUT:-10800}
deadline=$((SECONDS + limit))

export PNR_EFFORT=${PNR_EFFORT:-high}
export PNR_TOOL=laypnr

flow() {
  local left=$((deadline - SECONDS))
  if [ $left -le 0 ]; then
    echo "place: out of time after $limit s" >&2
    return 124
  fi
  # The flow unsets NUM_CORES between its steps and counts the cores again,
  # so a limit is passed on its command line.
  # shellcheck disable=SC2086
  timeout --kill-after=60 $left \
    make --no-print-directory -f "$flow_home/Makefile" DESIGN_CONFIG="$config" \
    DESIGN_NAME="$unit" WORK_HOME="$work" OPENROAD_EXE="$(command -v laypnr)" \
    ${NUM_CORES:+NUM_CORES=$NUM_CORES} ${FLOW_ARGS:-} "$@"
}

rm -rf "$work"
mkdir -p "$work/synth"
results=$work/results/asap7/$unit/base
keep=(-o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc")

run() {
  # Synthesis from the layout's own variables
  export SYNTH_GATESYN_ARGS=${SYNTH_GATESYN_ARGS:--effort high}
  export SYNTH_GATESYN_TCL=$tools_dir/pnr_synth.tcl
  if ! flow RESULTS_DIR="$work/synth" REPORTS_DIR="$work/synth" \
    --eval="unit-synth: ; \$(TIME_CMD) gatesyn --orfs -o $work/synth/$unit.v" unit-synth \
    > "$work/synth/synth.log" 2>&1; then
    tail -20 "$work/synth/synth.log"
    echo "place: synthesis of $unit failed, see $work/synth/synth.log" >&2
    return 1
  fi

  # Floorplan, macros, placement, clock tree and the timing repair after it
  flow SYNTH_NETLIST_FILES="$work/synth/$unit.v" cts > "$work/flow.log" 2>&1
  local status=$?
  if [ $status -ne 0 ]; then
    tail -20 "$work/flow.log"
    echo "place: the flow stopped on $unit (status $status), see $work/flow.log" >&2
    return 1
  fi

  # Timing with propagated clocks and placement parasitics
  flow "${keep[@]}" \
    --eval="unit-place-timing: ; \$(TIME_CMD) laypnr -exit $project_dir/syn/place_timing.tcl" \
    unit-place-timing > "$work/timing.log" 2>&1
  status=$?
  if [ $status -ne 0 ]; then
    tail -20 "$work/timing.log"
    echo "place: timing of $unit failed (status $status), see $work/timing.log" >&2
    return 1
  fi
}

echo "place: $unit"
run
status=$?
python3 "$tools_dir/place_summary.py" "$unit" "$work" "$work/summary.txt" || status=1
exit $status
