#!/usr/bin/env bash
# Runs every test of a list and prints one summary line.
# Usage: run_tests.sh LIST BUILD_DIR
# SIM_MODE=sim runs each test in the simulator given by SIM_CMD, SIM_TOP and
# SIM_SEED; SIM_MODE=verilator builds the testbench once and runs the binary.
# @BUILD@ in a test's arguments stands for BUILD_DIR.
set -u
list=$1
build=$2
mkdir -p "$build"
mode=${SIM_MODE:-sim}
files="-f dv/tb/ina_tb.f dv/model/ina_fp32_dpi.c"

if [ "$mode" = verilator ]; then
  if ! verilator --binary --timing --assert -Wno-fatal -O2 -j 0 \
      -CFLAGS "-O2 -ffp-contract=off" \
      --top-module tb -Mdir "$build/obj" -o tb $files >"$build/build.log" 2>&1; then
    tail -40 "$build/build.log"
    echo "0 passed, 1 failed"
    exit 1
  fi
fi

known_list=${KNOWN_LIST:-dv/tests/known_failing.list}
pass=0
fail=0
known=0
while read -r name args; do
  case "$name" in ''|'#'*) continue ;; esac
  args=${args//@BUILD@/$build}
  seed=$(sed -n 's/.*+seed=\([0-9]*\).*/\1/p' <<<"$args")
  log="$build/$name.log"
  start=$(date +%s)
  if [ "$mode" = verilator ]; then
    "$build/obj/tb" $args >"$log" 2>&1
  else
    $SIM_CMD $files $SIM_TOP tb $SIM_SEED "${seed:-1}" $args >"$log" 2>&1
  fi
  rc=$?
  secs=$(( $(date +%s) - start ))
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  if [ $rc -eq 0 ] && [ -n "$summary" ] && grep -qE '^[0-9]+ passed, 0 failed' <<<"$summary"; then
    pass=$((pass + 1))
    echo "PASS $name (${secs}s) $summary"
  elif [ -f "$known_list" ] && grep -qx "$name" "$known_list"; then
    known=$((known + 1))
    echo "KNOWN-FAIL $name (${secs}s, exit $rc) ${summary:-no summary line}"
  else
    fail=$((fail + 1))
    echo "FAIL $name (${secs}s, exit $rc) ${summary:-no summary line}"
    grep -iE 'error|fatal|mismatch|assert' "$log" | head -5
  fi
done <"$list"
[ $known -eq 0 ] || echo "$known known failures, listed in the known issues"
echo "tests: $pass passed, $fail failed"
[ $fail -eq 0 ]
