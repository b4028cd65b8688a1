#!/usr/bin/env bash
# Layout of units with gatesyn and laypnr under the stock flow, then eqcheck
# Usage: tools/pnr.sh BUILD_DIR UNIT...
set -uo pipefail

if [ $# -lt 2 ]; then
  echo "usage: $0 BUILD_DIR UNIT..." >&2
  exit 2
fi
build_dir=$(realpath -m "$1")
shift
tools_dir=$(cd "$(dirname "$0")" && pwd)
project_dir=$(dirname "$tools_dir")
flow_home=${FLOW_HOME:-/opt/orfs/flow}
config=$project_dir/syn/config.mk

for tool in gatesyn laypnr openroad eqcheck make; do
  command -v $tool >/dev/null || { echo "pnr: $tool is not installed" >&2; exit 1; }
done
[ -f "$flow_home/Makefile" ] || { echo "pnr: no flow Makefile in $flow_home" >&2; exit 1; }

# High effort in both tools: on the scheduler it gained some 50 ps of setup
# slack over normal effort, for a minute or two more on each unit.
export PNR_EFFORT=${PNR_EFFORT:-high}

mkdir -p "$build_dir"
summary=$build_dir/summary.txt
rm -f "$summary"

# The stock flow's make, with the router in place of OpenROAD. FLOW_ARGS can
# add settings for a trial, such as DIE_EDGE=80.
flow() {
  # shellcheck disable=SC2086
  make --no-print-directory -f "$flow_home/Makefile" DESIGN_CONFIG="$config" \
    DESIGN_NAME="$unit" WORK_HOME="$work" OPENROAD_EXE="$(command -v laypnr)" \
    ${FLOW_ARGS:-} "$@"
}

# laypnr's detailed router leaves hundreds of spacing faults at the pins of
# each fakeregfile macro, and OpenROAD's router routes the same global route
# clean. Units with macros are therefore routed in detail by OpenROAD, and
# every other step stays with laypnr. The two databases differ, so the layout
# crosses as DEF.
layout_with_macros() {
  local results=$work/results/asap7/$unit/base
  local logs=$work/logs/asap7/$unit/base
  local keep=(-o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc")

  if [ -z "${PNR_FROM_ROUTE:-}" ]; then
    flow SYNTH_NETLIST_FILES="$work/synth/$unit.v" grt || return 1

    printf 'read_db %s\nwrite_def %s\n' "$results/5_1_grt.odb" "$results/5_1_grt.def" \
      > "$work/def_export.tcl"
    laypnr -exit "$work/def_export.tcl" || return 1

    flow "${keep[@]}" \
      --eval="unit-route: ; $(command -v openroad) -exit $project_dir/syn/detail_route_def.tcl" \
      unit-route > "$logs/5_2_route.log" 2>&1
    local route_status=$?
    tail -40 "$logs/5_2_route.log"
    [ $route_status -eq 0 ] || return 1
  fi

  # The steps before detailed routing are never run again from here, even
  # where a file of syn/ is newer than their results (a new clone).
  local file
  for file in "$results"/[1-4]_* "$results"/5_1_*; do
    keep+=(-o "$file")
  done

  # OpenROAD counts a macro pin into the area of the wire that lands on it, and
  # laypnr does not, so a few short landings fail the minimum area of M4 in
  # laypnr's check. finish_route mends most of them. On the datapath it left
  # two landings that jog through M5 and M6 beside their own wire, and what it
  # leaves gets a patch from syn/macro_pin_patches.tcl. The routed DEF also
  # leaves the cells' supply pins on no net, so they are connected to the
  # power nets again before the final checks.
  {
    echo 'foreach lef [concat $::env(TECH_LEF) $::env(SC_LEF) $::env(ADDITIONAL_LEFS)] {'
    echo '  read_lef $lef'
    echo '}'
    echo "read_def $results/5_2_route.def"
    echo 'add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power'
    echo 'add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground'
    echo 'global_connect'
    echo "drt::check_drc -output_file $work/reports/asap7/$unit/base/5_import_drc.rpt"
    echo 'puts "finish_route: [finish_route] violations left"'
    echo "source $project_dir/syn/macro_pin_patches.tcl"
    echo "set faulty [patch_macro_pin_landings $work/reports/asap7/$unit/base/5_patch_drc.rpt]"
    echo 'puts "pin landings: $faulty still faulty"'
    echo "write_db $results/5_2_route.odb"
  } > "$work/def_import.tcl"
  flow "${keep[@]}" --eval="unit-import: ; laypnr -exit $work/def_import.tcl" unit-import \
    || return 1

  flow "${keep[@]}" SYNTH_NETLIST_FILES="$work/synth/$unit.v"
}

run_unit() {
  # PNR_FROM_ROUTE=1 keeps the unit's build folder and goes on from the DEF of
  # OpenROAD's router, for a change in the steps after detailed routing. The
  # flow log and the layout time then add to those of the earlier run.
  local earlier=0
  if [ -n "${PNR_FROM_ROUTE:-}" ]; then
    if [ ! -f "$work/results/asap7/$unit/base/5_2_route.def" ]; then
      echo "pnr: $unit has no routed DEF to go on from" >&2
      return 1
    fi
    earlier=$(cat "$work/flow_seconds.txt" 2>/dev/null || echo 0)
  else
    synthesize_unit || return 1
  fi

  # Layout
  local start=$SECONDS
  local flow_status
  if grep -q fakeregfile "$work/synth/$unit.v"; then
    layout_with_macros >> "$work/flow.log" 2>&1
    flow_status=$?
  else
    flow SYNTH_NETLIST_FILES="$work/synth/$unit.v" >> "$work/flow.log" 2>&1
    flow_status=$?
  fi
  echo "$((SECONDS - start + earlier))" > "$work/flow_seconds.txt"
  if [ $flow_status -ne 0 ]; then
    tail -20 "$work/flow.log"
    echo "pnr: the flow stopped on $unit, see $work/flow.log" >&2
  fi

  # Equivalence of the routed netlist
  local routed=$work/results/asap7/$unit/base/6_final.v
  if [ -f "$routed" ]; then
    "$tools_dir/eqcheck.sh" "$unit" "$routed" "$work/eq"
  fi
  return $flow_status
}

synthesize_unit() {
  local start=$SECONDS
  rm -rf "$work"
  mkdir -p "$work/synth" "$work/eq/in"

  # Synthesis from the layout's own variables, and the reference for eqcheck
  export PNR_TOOL=laypnr
  export SYNTH_GATESYN_ARGS=${SYNTH_GATESYN_ARGS:--effort high}
  export SYNTH_GATESYN_TCL=$tools_dir/pnr_synth.tcl
  export SYNTH_GATESYN_STAGES=$work/synth/stages
  if ! flow RESULTS_DIR="$work/synth" REPORTS_DIR="$work/synth" \
    --eval="unit-synth: ; gatesyn --orfs -o $work/synth/$unit.v" unit-synth \
    > "$work/synth/synth.log" 2>&1; then
    tail -20 "$work/synth/synth.log"
    echo "pnr: synthesis of $unit failed, see $work/synth/synth.log" >&2
    return 1
  fi
  unset SYNTH_GATESYN_STAGES
  if ! flow RESULTS_DIR="$work/synth" REPORTS_DIR="$work/synth" \
    --eval="unit-ref: ; gatesyn --orfs -ref $work/eq/in/ref.v" unit-ref \
    > "$work/synth/ref.log" 2>&1; then
    tail -20 "$work/synth/ref.log"
    echo "pnr: the reference of $unit failed, see $work/synth/ref.log" >&2
    return 1
  fi
  flow --eval='unit-libs: ; @echo $(WC_LIB_FILES)' unit-libs > "$work/eq/libs.txt"
  echo "$((SECONDS - start))" > "$work/synth/seconds.txt"
}

status=0
for unit in "$@"; do
  work=$build_dir/$unit
  echo "pnr: $unit"
  run_unit || status=1
  python3 "$tools_dir/pnr_summary.py" "$unit" "$work" "$summary" || status=1
done

echo
cat "$summary"
exit $status
