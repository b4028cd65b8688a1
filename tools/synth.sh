#!/usr/bin/env bash
# Synthesis of one top with gatesyn, then the report check
# Usage: tools/synth.sh TOP FILE_LIST SDC BUILD_DIR
set -euo pipefail

if [ $# -ne 4 ]; then
  echo "usage: $0 TOP FILE_LIST SDC BUILD_DIR" >&2
  exit 2
fi
top=$1
file_list=$2
sdc=$3
build_dir=$4
tools_dir=$(cd "$(dirname "$0")" && pwd)
platform_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7

command -v gatesyn >/dev/null || { echo "synth: gatesyn is not installed" >&2; exit 1; }
[ -d "$platform_dir/lib/NLDM" ] || { echo "synth: no ASAP7 libraries in $platform_dir" >&2; exit 1; }
[ -f "$file_list" ] || { echo "synth: file list $file_list is missing" >&2; exit 1; }

# Old reports must never pass for new ones
out_dir=$build_dir/$top
rm -rf "$out_dir"
mkdir -p "$out_dir"
log=$out_dir/synth.log

if ! gatesyn "$tools_dir/synth.tcl" "$top" "$file_list" "$sdc" "$out_dir" "$platform_dir" \
  > "$log" 2>&1; then
  tail -30 "$log"
  echo "synth: gatesyn failed on $top, see $log" >&2
  exit 1
fi

python3 "$tools_dir/synth_summary.py" "$top" "$out_dir" "$build_dir/summary.txt"
