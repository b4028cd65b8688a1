#!/usr/bin/env bash
# Runs every test of a list and prints one summary line.
# Usage: [TEST_JOBS=N] run_tests.sh LIST BUILD_DIR
# SIM_MODE=sim runs each test in the simulator given by SIM_CMD, SIM_TOP and
# SIM_SEED; SIM_MODE=verilator builds the testbench once and runs the binary.
# TB_FILES and TB_TOP name the testbench (the engine's by default) and TB_DUT
# the module of the design under test.
# @BUILD@ in a test's arguments stands for BUILD_DIR, and @RANDOM_INIT@ for
# the options that start TB_DUT from a random state drawn from the test's seed
# (SIM_RANDOM_INIT, in which @SEED@ and @MODULE@ are filled in).
set -u
list=$1
build=$2
mkdir -p "$build"
mode=${SIM_MODE:-sim}
jobs=${TEST_JOBS:-$(nproc)}
files=${TB_FILES:-"-f dv/tb/ina_tb.f dv/model/ina_fp32_dpi.c"}
top=${TB_TOP:-tb}
dut=${TB_DUT:-ina_top}

# Only the model's hot code is optimized, because the C++ compile of the cold
# code at -O2 takes many times longer than all the runs that it would speed up.
if [ "$mode" = verilator ]; then
  if ! verilator --binary --timing --assert -Wno-fatal -O2 -j 0 \
      --output-split-cfuncs 5000 -CFLAGS -ffp-contract=off \
      -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_GLOBAL=-O2 \
      --top-module "$top" -Mdir "$build/obj" -o tb $files >"$build/build.log" 2>&1; then
    tail -40 "$build/build.log"
    echo "0 passed, 1 failed"
    exit 1
  fi
fi

# Options of a random initial state, or nothing when the simulator has none
random_init() {
  local seed=$1 options
  if [ "$mode" = verilator ]; then
    echo "+verilator+rand+reset+2 +verilator+seed+$seed"
    return 0
  fi
  [ -n "${SIM_RANDOM_INIT:-}" ] || return 1
  options=${SIM_RANDOM_INIT//@SEED@/$seed}
  echo "${options//@MODULE@/$dut}"
}

# One test, with its own log, exit code and run time
run_one() {
  local name=$1 args=$2 seed log start init
  args=${args//@BUILD@/$build}
  seed=$(sed -n 's/.*+seed=\([0-9]*\).*/\1/p' <<<"$args")
  log="$build/$name.log"
  start=$(date +%s)
  if [[ "$args" == *@RANDOM_INIT@* ]]; then
    if ! init=$(random_init "${seed:-1}"); then
      echo "no option for a random initial state (SIM_RANDOM_INIT)" >"$log"
      echo 1 >"$build/$name.rc"
      echo 0 >"$build/$name.seconds"
      return
    fi
    args=${args//@RANDOM_INIT@/$init}
  fi
  if [ "$mode" = verilator ]; then
    "$build/obj/tb" $args >"$log" 2>&1
  else
    $SIM_CMD $files $SIM_TOP "$top" $SIM_SEED "${seed:-1}" $args >"$log" 2>&1
  fi
  echo $? >"$build/$name.rc"
  echo $(($(date +%s) - start)) >"$build/$name.seconds"
}

# Tests are independent, so they run several at a time
while read -r name args; do
  case "$name" in '' | '#'*) continue ;; esac
  rm -f "$build/$name.rc" "$build/$name.seconds"
  while [ "$(jobs -pr | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_one "$name" "$args" &
done <"$list"
wait

known_list=${KNOWN_LIST:-dv/tests/known_failing.list}
pass=0
fail=0
known=0
while read -r name args; do
  case "$name" in ''|'#'*) continue ;; esac
  log="$build/$name.log"
  rc=$(cat "$build/$name.rc" 2>/dev/null || echo missing)
  secs=$(cat "$build/$name.seconds" 2>/dev/null || echo '?')
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" 2>/dev/null | tail -1)
  if [ "$rc" = 0 ] && [ -n "$summary" ] && grep -qE '^[0-9]+ passed, 0 failed' <<<"$summary"; then
    pass=$((pass + 1))
    echo "PASS $name (${secs}s) $summary"
  elif [ -f "$known_list" ] && grep -qx "$name" "$known_list"; then
    known=$((known + 1))
    echo "KNOWN-FAIL $name (${secs}s, exit $rc) ${summary:-no summary line}"
  else
    fail=$((fail + 1))
    echo "FAIL $name (${secs}s, exit $rc) ${summary:-no summary line}"
    grep -iE 'error|fatal|mismatch|assert' "$log" 2>/dev/null | head -5
  fi
done <"$list"
[ $known -eq 0 ] || echo "$known known failures, listed in the known issues"
echo "tests: $pass passed, $fail failed"
[ $fail -eq 0 ]
