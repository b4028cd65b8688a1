#!/usr/bin/env bash
# Model-checks the protocol models with rumur
set -euo pipefail

models_dir=$(cd "$(dirname "$0")" && pwd)
build_dir=${1:-build/murphi}
only=${2:-}
time_limit=300

# On a shared machine, set MODEL_THREADS and MODEL_MEMORY_KIB to cap each run
threads=${MODEL_THREADS:-0}
memory_kib=${MODEL_MEMORY_KIB:-unlimited}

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
  if [[ -n $only && $name != $only* ]]; then
    return
  fi
  rumur --threads "$threads" --deadlock-detection off --pack-state off \
    --output "$build_dir/$name.c" "$model"
  cc -O2 -mcx16 -o "$build_dir/$name" "$build_dir/$name.c" -lpthread
  if (ulimit -v "$memory_kib" && timeout "$time_limit" nice "$build_dir/$name") > "$log" 2>&1 &&
     grep -q "No error found" "$log" && grep -aq "states," "$log"; then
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

# The transport's message model runs twice: with unbounded loss and a timer
# that may expire at any time, and with two losses, a patient timer and a
# retry limit of three, where every message must complete.
check rdma_protocol "$models_dir/rdma_protocol.m"
configure "$models_dir/rdma_protocol.m" "$build_dir/rdma_protocol_live.m" \
  DROP_BUDGET=2 EARLY_EXPIRY=0 RETRY_LIMIT=3
check rdma_protocol_live "$build_dir/rdma_protocol_live.m"

# Both state pipelines together fit at three inputs. Each one alone, with a
# stand-in for the other's credit takes, runs at its own largest budget.
check rdma_pipeline "$models_dir/rdma_pipeline.m"
configure "$models_dir/rdma_pipeline.m" "$build_dir/rdma_pipeline_requester.m" \
  RESPONDER_ON=0 INPUT_BUDGET=2
check rdma_pipeline_requester "$build_dir/rdma_pipeline_requester.m"
configure "$models_dir/rdma_pipeline.m" "$build_dir/rdma_pipeline_responder.m" \
  REQUESTER_ON=0 INPUT_BUDGET=4
check rdma_pipeline_responder "$build_dir/rdma_pipeline_responder.m"

exit "$failed"
