#!/usr/bin/env bash
# Gate-level runs of a synthesized netlist in Poppy, started from X
# Usage: tools/gate.sh NETLIST RTL_LIST TEST_LIST BUILD_DIR
set -uo pipefail

if [ $# -ne 4 ]; then
  echo "usage: $0 NETLIST RTL_LIST TEST_LIST BUILD_DIR" >&2
  exit 2
fi
netlist=$1
rtl_list=$2
test_list=$3
build_dir=$4
cell_dir=${GATE_CELL_DIR:-${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell}
check_cycles=${GATE_X_CYCLES:-200}
run_limit=${GATE_TIMEOUT:-3600}
tb_list=dv/tb/ina_tb_gate.f
model_c=dv/model/ina_fp32_dpi.c

fail() {
  echo "gate: $*" >&2
  exit 1
}

# Tools and inputs
command -v poppy >/dev/null || fail "poppy is not installed"
[ -x /usr/bin/time ] || fail "/usr/bin/time is missing, so no figures can be taken"
[ -s "$netlist" ] || fail "netlist $netlist is missing or empty, run make synth first"
for file in "$rtl_list" "$test_list" "$tb_list" "$model_c"; do
  [ -f "$file" ] || fail "$file is missing"
done
cells=()
for group in AO INVBUF OA SEQ SIMPLE; do
  model=$(ls "$cell_dir"/asap7sc7p5t_${group}_RVT_*.v 2>/dev/null | head -1)
  [ -n "$model" ] || fail "no ASAP7 $group cell model in $cell_dir"
  cells+=(-v "$model")
done
[ -f "$cell_dir/empty.v" ] || fail "no empty.v in $cell_dir"
cells+=(-v "$cell_dir/empty.v")

# A netlist older than its RTL would pass for a design that no longer exists
while read -r source; do
  case "$source" in ''|'#'*|'//'*|-*|+*) continue ;; esac
  [ -f "$source" ] || fail "$source of $rtl_list is missing"
  [ "$source" -nt "$netlist" ] && fail "$source is newer than $netlist, run make synth again"
done <"$rtl_list"

rm -rf "$build_dir"
mkdir -p "$build_dir"
summary=$build_dir/summary.txt
echo "netlist $netlist, $(grep -c '_ASAP7_75t_R ' "$netlist") cells," \
  "$(grep -c '^ *fakeregfile_128x64 ' "$netlist") macros" >"$summary"

# Four-state run from X. No -initreg, --x-initial or --two-state option is
# given, so every flop and every macro word holds X until reset or a write.
# -nospecify, because the cell models' timing checks need an SDF.
sim_options=(sim --threads 1 -nospecify "${cells[@]}" "$netlist" -f "$tb_list")

failed=0

# One run: name, pass pattern, then the simulator's own arguments
run() {
  local name=$1
  local pattern=$2
  shift 2
  local log=$build_dir/$name.log
  local figures=$build_dir/$name.time
  local rc verdict
  /usr/bin/time -o "$figures" -f "%e %M" timeout "$run_limit" poppy "${sim_options[@]}" "$@" \
    >"$log" 2>&1
  rc=$?
  [ $rc -eq 124 ] && echo "gate: $name stopped after $run_limit s" >>"$log"
  # The figures are on the last line, below a note of a non-zero exit
  read -r seconds peak_kb < <(tail -1 "$figures" 2>/dev/null)
  [[ ${peak_kb:-} =~ ^[0-9]+$ ]] || { seconds=unknown; peak_kb=0; }
  if [ $rc -eq 0 ] && grep -qE '^[0-9]+ passed, 0 failed' "$log" && grep -qE "$pattern" "$log"; then
    verdict=PASS
  else
    verdict=FAIL
    failed=$((failed + 1))
  fi
  printf '%s %s (exit %d, %s s, peak %d MB) %s\n' "$verdict" "$name" "$rc" "$seconds" \
    $((peak_kb / 1024)) "$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)" \
    | tee -a "$summary"
  if [ $verdict = FAIL ]; then
    grep -E 'reset_x:|gate:|FAIL|rror|mismatch' "$log" | head -8
  fi
}

# Start-from-X reset check
run reset_x "every control output known for $check_cycles cycles" \
  --top tb_reset_x +check_cycles="$check_cycles"

# Top-level tests of the list, against the reference model
tests=0
while read -r name args; do
  case "$name" in ''|'#'*) continue ;; esac
  args=${args//@BUILD@/$build_dir}
  seed=$(sed -n 's/.*+seed=\([0-9]*\).*/\1/p' <<<"$args")
  # shellcheck disable=SC2086
  run "$name" '^\[[0-9]+\] test .* ends' "$model_c" --top tb --seed "${seed:-1}" $args
  tests=$((tests + 1))
done <"$test_list"
[ $tests -gt 0 ] || { echo "FAIL $test_list names no test" | tee -a "$summary"; failed=$((failed + 1)); }

echo "gate: $failed failed, summary in $summary"
[ $failed -eq 0 ]
