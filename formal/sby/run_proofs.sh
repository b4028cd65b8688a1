#!/usr/bin/env bash
# Runs the proof jobs in this folder, all of them or those named, and fails
# unless each one ends in PASS.
# Usage: [FORMAL_JOBS=N] run_proofs.sh [BUILD_DIR [JOB ...]]
set -u
here=$(cd "$(dirname "$0")" && pwd)
build=${1:-$here/../../build/formal}
shift $(($# > 0 ? 1 : 0))
mkdir -p "$build"
build=$(cd "$build" && pwd)

# Jobs run in parallel, at most FORMAL_JOBS at a time (all by default). Each
# is cut off after job_limit seconds to keep the run under five minutes, and
# a job that is cut off fails.
job_limit=${FORMAL_JOB_LIMIT:-280}

for tool in sby yosys yosys-abc yices-smt2 bitwuzla; do
  command -v "$tool" >/dev/null || { echo "missing tool: $tool"; echo "0 passed, 1 failed"; exit 1; }
done

cd "$here"
jobs=()
if [ $# -gt 0 ]; then
  for job in "$@"; do
    [ -f "$job.sby" ] || { echo "no proof job $job"; echo "0 passed, 1 failed"; exit 1; }
    jobs+=("$job")
  done
else
  for file in *.sby; do
    jobs+=("${file%.sby}")
  done
fi
parallel=${FORMAL_JOBS:-${#jobs[@]}}

# A job named after a row of the mutant table (m13.sby) is a miter of the
# design against that mutant. It reads a copy of the mutated file, made here
# as the mutant script makes it, with the module renamed to module_id. The job
# finds the copy through MUTANT_COPY.
plant_mutant() {
  local id=$1 dir=$2 row file line old new module target
  row=$(awk -F'\t' -v id="$id" '$1 == id' ../../dv/mutants/mutants.tsv)
  IFS=$'\t' read -r _ _ _ file line old new _ <<<"$row"
  [ -n "$file" ] && [ -f "../../$file" ] || return 1
  target=$(sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//' "../../$file" |
    awk -v old="$old" '$0 == old { print NR }')
  [ "$(wc -w <<<"$target")" -eq 1 ] || return 1
  module=$(basename "$file" .sv)
  mkdir -p "$dir"
  awk -v target="$target" -v new="$new" \
    'NR == target { match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) new; next } { print }' \
    "../../$file" | sed "s/^module $module\$/module ${module}_$id/" >"$dir/${module}_$id.sv"
}

for job in "${jobs[@]}"; do
  while [ "$(jobs -pr | wc -l)" -ge "$parallel" ]; do
    wait -n
  done
  (
    rm -rf "${build:?}/$job" "$build/$job.rc" "$build/$job.copy"
    start=$(date +%s)
    if [[ $job =~ ^m[0-9]+$ ]] && ! plant_mutant "$job" "$build/$job.copy"; then
      echo "mutant $job not found on its line" >"$build/$job.log"
      echo 1 >"$build/$job.rc"
    else
      MUTANT_COPY="$build/$job.copy" timeout -k 10 "$job_limit" \
        sby -f "$job.sby" -d "$build/$job" >"$build/$job.log" 2>&1
      echo $? >"$build/$job.rc"
    fi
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
