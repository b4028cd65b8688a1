#!/usr/bin/env bash
# eqcheck of a routed netlist against the RTL reference of its unit
# Usage: tools/eqcheck.sh UNIT NETLIST EQ_DIR
# EQ_DIR holds in/ref.v and in/ref.v.boxes from gatesyn --orfs -ref, and
# libs.txt with the slow corner libraries. The synthesis stages are read from
# EQ_DIR/../synth/stages.
set -uo pipefail

if [ $# -ne 3 ]; then
  echo "usage: $0 UNIT NETLIST EQ_DIR" >&2
  exit 2
fi
unit=$1
netlist=$(realpath "$2")
eq_dir=$(realpath "$3")
result=$eq_dir/result.txt
rm -f "$result"

command -v eqcheck >/dev/null || { echo "eqcheck: not installed" >&2; echo "error 5" > "$result"; exit 1; }
for file in in/ref.v in/ref.v.boxes libs.txt ../synth/stages; do
  [ -e "$eq_dir/$file" ] || { echo "eqcheck: $eq_dir/$file is missing" >&2; echo "error 4" > "$result"; exit 1; }
done

# eqcheck refuses inputs in its own folder and paths through links, so the
# inputs are copied one folder below the real one.
cp "$netlist" "$eq_dir/in/routed.v"
rm -rf "$eq_dir/in/stages"
cp -r "$eq_dir/../synth/stages" "$eq_dir/in/stages"

libs=$(tr -s ' \n' '\n' < "$eq_dir/libs.txt" | sed -e '/^$/d' -e "s/.*/'&'/" | paste -sd, -)
cat > "$eq_dir/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck.log'
budget_wall_s: 3600
EOF

cd "$eq_dir" || exit 1
start=$SECONDS
eqcheck --config job.yaml > run.log 2>&1
status=$?
echo "$((SECONDS - start))" > seconds.txt

# Only exit 0 is a proof. 1 is a difference, 2 no answer, 3 to 5 a refused run.
case $status in
  0) echo "pass" > "$result" ;;
  1) echo "fail 1" > "$result" ;;
  *) echo "error $status" > "$result" ;;
esac
tail -5 run.log
exit $((status != 0))
