#!/usr/bin/env bash
# Runs every proof job in this folder and fails unless each one ends in PASS.
# Usage: run_proofs.sh [BUILD_DIR]
set -u
here=$(cd "$(dirname "$0")" && pwd)
build=${1:-$here/../../build/formal}
mkdir -p "$build"
build=$(cd "$build" && pwd)

# Jobs run in parallel. Each is cut off after job_limit seconds to keep the
# run under five minutes, and a job that is cut off fails.
job_limit=${FORMAL_JOB_LIMIT:-280}

for tool in sby yosys yosys-abc yices-smt2 bitwuzla; do
  command -v "$tool" >/dev/null || { echo "missing tool: $tool"; echo "0 passed, 1 failed"; exit 1; }
done

cd "$here"
jobs=()
for file in *.sby; do
  jobs+=("${file%.sby}")
done

for job in "${jobs[@]}"; do
  (
    rm -rf "${build:?}/$job" "$build/$job.rc"
    start=$(date +%s)
    timeout -k 10 "$job_limit" sby -f "$job.sby" -d "$build/$job" >"$build/$job.log" 2>&1
    echo $? >"$build/$job.rc"
    echo $(($(date +%s) - start)) >"$build/$job.seconds"
  ) &
done
wait

pass=0
fail=0
for job in "${jobs[@]}"; do
  status=$(cut -d' ' -f1 "$build/$job/status" 2>/dev/null)
  rc=$(cat "$build/$job.rc" 2>/dev/null)
  seconds=$(cat "$build/$job.seconds" 2>/dev/null)
  if [ "$status" = PASS ] && [ "$rc" = 0 ]; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
    grep -E "failed assertion|unreached cover|ERROR" "$build/$job.log" | head -5
    [ "$rc" = 124 ] && status=TIMEOUT
    status=${status:-ERROR}
  fi
  printf '%-10s %-8s %4s s\n' "$job" "$status" "$seconds"
done

echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
