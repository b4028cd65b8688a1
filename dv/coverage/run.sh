#!/usr/bin/env bash
# Line, branch and functional coverage of the top-level test list
# Usage: run.sh [BUILD_DIR] [LIST]
# @BUILD@ in a test's arguments stands for BUILD_DIR.
set -u
build=${1:-build/coverage}
list=${2:-dv/tests/top.list}
exclusions=dv/coverage/exclusions.txt
known_list=${KNOWN_LIST:-dv/tests/known_failing.list}
jobs=${COVERAGE_JOBS:-$(nproc)}
test_timeout=${COVERAGE_TIMEOUT:-1800}
goal=90

for tool in verilator verilator_coverage; do
  command -v "$tool" >/dev/null || { echo "missing tool: $tool"; exit 1; }
done
mkdir -p "$build/logs" "$build/data"
rm -f "$build"/data/*.dat "$build"/logs/*.log "$build"/logs/*.rc

# The list is read once, so that it matches the binary
[ -f "$list" ] || { echo "missing test list: $list"; exit 1; }
cp "$list" "$build/tests.list"
list=$build/tests.list

# Build once with coverage. Cold code (coverage setup, constructors) is left
# unoptimized and long functions are split, because at -O2 the C++ compile of
# the coverage setup alone took over half an hour.
if ! verilator --binary --timing --assert -Wno-fatal -O2 -j 0 \
    --output-split-cfuncs 5000 -CFLAGS -ffp-contract=off \
    -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_GLOBAL=-O2 --coverage-line --coverage-user \
    --top-module tb -Mdir "$build/obj" -o tb \
    -f dv/tb/ina_tb.f dv/model/ina_fp32_dpi.c >"$build/build.log" 2>&1; then
  tail -40 "$build/build.log"
  echo "coverage build failed"
  exit 1
fi

# Every test of the list, several at a time, each with its own data file
run_one() {
  local build=$1 name=$2 args=$3
  args=${args//@BUILD@/$build}
  timeout "$test_timeout" "$build/obj/tb" $args +verilator+coverage+file+"$build/data/$name.dat" \
    >"$build/logs/$name.log" 2>&1
  echo $? >"$build/logs/$name.rc"
}
export -f run_one
export test_timeout
grep -vE '^[[:space:]]*(#|$)' "$list" |
  while read -r name args; do printf '%s\0%s\0%s\0' "$build" "$name" "$args"; done |
  xargs -0 -n 3 -P "$jobs" bash -c 'run_one "$0" "$1" "$2"'

pass=0
fail=0
known=0
merged=()
while read -r name args; do
  case "$name" in '' | '#'*) continue ;; esac
  log="$build/logs/$name.log"
  rc=$(cat "$build/logs/$name.rc" 2>/dev/null || echo missing)
  if [ "$rc" = 0 ] && grep -qE '^[0-9]+ passed, 0 failed' "$log" && [ -s "$build/data/$name.dat" ]; then
    pass=$((pass + 1))
    merged+=("$build/data/$name.dat")
  elif [ -f "$known_list" ] && grep -qx "$name" "$known_list"; then
    known=$((known + 1))
    echo "KNOWN-FAIL $name (exit $rc), its coverage is not counted"
  else
    fail=$((fail + 1))
    echo "FAIL $name (exit $rc), its coverage is not counted"
    grep -iE 'error|fatal|mismatch|assert' "$log" | head -3
  fi
done <"$list"
echo "tests: $pass passed, $fail failed, $known known failures"
[ $pass -gt 0 ] || { echo "no passing test to measure"; exit 1; }

verilator_coverage --write "$build/merged.dat" "${merged[@]}" || exit 1

# RTL points only: no checkers, no macro model, no exclusions
awk -v exclusions="$exclusions" -v report="$build/exclusions.log" '
  function field(record, key,    parts, i, pair) {
    n = split(record, parts, "\001")
    for (i = 1; i <= n; i++) {
      split(parts[i], pair, "\002")
      if (pair[1] == key) return pair[2]
    }
    return ""
  }
  BEGIN {
    while ((getline entry < exclusions) > 0) {
      if (entry ~ /^[[:space:]]*(#|$)/) continue
      if (split(entry, cols, "|") < 4) { print "malformed exclusion: " entry > "/dev/stderr"; bad = 1; continue }
      for (c = 1; c <= 4; c++) gsub(/^[[:space:]]+|[[:space:]]+$/, "", cols[c])
      split(cols[1], where, ":")
      file = where[1]; line = where[2]
      if (cols[4] == "") { print "exclusion without a reason: " entry > "/dev/stderr"; bad = 1; continue }
      # A line that moved is found again by its text, when that text is unique
      text = ""
      found = 0
      for (k = 1; (getline source < file) > 0; k++) {
        if (k == line) text = source
        if (index(source, cols[3])) { found++; moved = k }
      }
      close(file)
      if (index(text, cols[3]) == 0) {
        if (found != 1) {
          print "exclusion out of date, " file ":" line " no longer reads \"" cols[3] "\"" > "/dev/stderr"
          bad = 1
          continue
        }
        print "exclusion " file ":" line " found at line " moved > "/dev/stderr"
        line = moved
      }
      excluded[file SUBSEP line SUBSEP cols[2]] = entry
      used[file SUBSEP line SUBSEP cols[2]] = 0
    }
  }
  /^C / {
    record = $0
    sub(/^C \047/, "", record)
    sub(/\047 [0-9]+$/, "", record)
    file = field(record, "f")
    type = field(record, "t")
    if (file !~ /^rtl\// || file ~ /_chk\.sv$/ || file ~ /^rtl\/macros\//) next
    if (type != "line" && type != "branch") next
    key = file SUBSEP field(record, "l") SUBSEP field(record, "o")
    if (key in excluded) { used[key]++; print "excluded: " excluded[key] > report; next }
  }
  { print }
  END {
    for (key in used) if (used[key] == 0) {
      split(key, parts, SUBSEP)
      print "exclusion matches no point: " parts[1] ":" parts[2] " " parts[3] > "/dev/stderr"
      bad = 1
    }
    exit bad
  }' "$build/merged.dat" | grep -E '^(#|C )' >"$build/rtl.dat"
status=("${PIPESTATUS[@]}")
[ "${status[0]}" = 0 ] || { echo "exclusions do not match the RTL"; exit 1; }

# Summary per RTL file and in all
figures() {
  verilator_coverage -report summary "$1" | awk '
    $1 == "line" || $1 == "branch" {
      sub(/^[^(]*\(/, "")
      gsub(/[ )]/, "")
      split($0, count, "/")
      printf "%s %s ", count[1], count[2]
    }'
}
row() {
  awk -v name="$1" -v lh="$2" -v lt="$3" -v bh="$4" -v bt="$5" 'BEGIN {
    printf "%-36s %6.1f%% %5d/%-5d %6.1f%% %5d/%-5d\n", name,
      lt ? 100 * lh / lt : 0, lh, lt, bt ? 100 * bh / bt : 0, bh, bt
  }'
}
rm -rf "$build/files" "$build/units"
mkdir -p "$build/files" "$build/units"
awk -v out="$build" '
  function add(path) {
    if (!(path in seen)) { print "# SystemC::Coverage-3" > path; seen[path] = 1 }
    print > path
  }
  /^#/ { next }
  {
    file = $0
    sub(/^.*\001f\002/, "", file)
    sub(/\001.*$/, "", file)
    unit = file
    sub(/\/[^\/]*$/, "", unit)
    gsub(/\//, "__", file)
    gsub(/\//, "__", unit)
    add(out "/files/" file ".dat")
    add(out "/units/" unit ".dat")
  }' "$build/rtl.dat"
summary="$build/summary.txt"
{
  printf '%-36s %18s %18s\n' "RTL" "line points" "branch points"
  for data in "$build"/units/*.dat "$build"/files/*.dat; do
    name=$(basename "$data" .dat)
    row "${name//__//}" $(figures "$data")
  done
  row "all RTL" $(figures "$build/rtl.dat")
} >"$summary"
cat "$summary"

# Annotated sources
rm -rf "$build/annotated"
verilator_coverage --annotate "$build/annotated" --annotate-all --annotate-min 1 "$build/rtl.dat" >/dev/null || exit 1

# Cover points of the test plan: every bin must be hit
verilator_coverage --filter-type covergroup -report hierarchy "$build/merged.dat" | awk '
  /^Design Unit/ { exit }
  /^  [^ ]/ { name = $1; sub(/^__vlAnonCG_/, "", name); next }
  /covergroup :/ && split(name, parts, ".") <= 2 {
    sub(/^ *covergroup : */, "")
    printf "%-48s %s\n", name, $0
  }' >"$build/cover_points.txt"
awk -F '\001' '/^C / && /covergroup/ {
    for (i = 2; i <= NF; i++) if (substr($i, 1, 1) == "h") name = substr($i, 3)
    sub(/\047.*/, "", name)
    count = $NF; sub(/.* /, "", count)
    total++
    if (count + 0 == 0) { missed++; print "  not hit: " name }
  }
  END { printf "cover points: %d of %d bins hit\n", total - missed, total; exit total == 0 || missed != 0 }' \
  "$build/merged.dat" >"$build/cover_holes.txt"
cover_ok=$?
cat "$build/cover_holes.txt"

# Goals
ok=1
read -r lhit ltotal bhit btotal <<<"$(figures "$build/rtl.dat")"
if ! [[ "$lhit $ltotal $bhit $btotal" =~ ^[0-9]+\ [0-9]+\ [0-9]+\ [0-9]+$ ]]; then
  echo "no line and branch figures for the RTL"
  exit 1
fi
for pair in "line $lhit $ltotal" "branch $bhit $btotal"; do
  read -r kind hit total <<<"$pair"
  if [ "$total" -eq 0 ] || [ $((hit * 100)) -lt $((goal * total)) ]; then
    echo "$kind coverage $hit/$total is below $goal%"
    ok=0
  fi
done
[ $cover_ok -eq 0 ] || ok=0
[ $fail -eq 0 ] || ok=0
[ $ok -eq 1 ] && echo "coverage goals met" || echo "coverage goals missed"
[ $ok -eq 1 ]
