#!/usr/bin/env bash
# Model-checks the protocol models with rumur
set -euo pipefail

models_dir=$(cd "$(dirname "$0")" && pwd)
build_dir=${1:-build/murphi}
time_limit=300

mkdir -p "$build_dir"
for tool in rumur cc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "run_models: $tool not found (rumur is the apt package rumur)" >&2
    exit 1
  fi
done

# Copy a model with some of its constants changed, given as NAME=VALUE
configure() {
  local source=$1 target=$2
  shift 2
  cp "$source" "$target"
  for setting in "$@"; do
    local name=${setting%%=*} value=${setting#*=}
    grep -q "^  $name: " "$target" || { echo "run_models: no constant $name" >&2; exit 1; }
    sed -i "s/^  $name: .*;/  $name: $value;/" "$target"
  done
}

# A finished run stutters, so rumur's own deadlock check is off. Progress
# is checked by the liveness property and the deadlock invariant instead.
check() {
  local name=$1 model=$2
  local log=$build_dir/$name.log
  rumur --deadlock-detection off --pack-state off --output "$build_dir/$name.c" "$model"
  cc -O2 -mcx16 -o "$build_dir/$name" "$build_dir/$name.c" -lpthread
  if timeout "$time_limit" "$build_dir/$name" > "$log" 2>&1 && grep -q "No error found" "$log"; then
    echo "$name: passed, $(grep -a "states," "$log" | tail -1 | sed 's/^[[:space:]]*//')"
  else
    echo "$name: FAILED (error, crash or time limit of $time_limit s), see $log"
    tail -n 40 "$log"
    failed=1
  fi
}

failed=0

check retransmit "$models_dir/retransmit.m"
check commit_pipeline "$models_dir/commit_pipeline.m"

# Three workers make merges of non-final contributions possible. That run
# only fits in the time limit at two sequences (no slot reuse), with no
# duplicates, a one-cycle fold and one-beat results.
configure "$models_dir/commit_pipeline.m" "$build_dir/commit_pipeline_3w.m" \
  NUM_WORKERS=3 NUM_SEQS=2 EXTRA_BUDGET=0 FOLD_CYCLES=1 RESULT_BEATS=1
check commit_pipeline_3w "$build_dir/commit_pipeline_3w.m"

exit "$failed"
