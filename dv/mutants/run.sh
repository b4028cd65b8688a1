#!/usr/bin/env bash
# Runs each mutant of the table against its test in a copy of rtl/ and dv/
# Usage: dv/mutants/run.sh [-b engine|rdma] [-f TABLE] [-U UNITS] [-u] [-j JOBS] [-t SECONDS] [ID ...]
# (-u writes the results into the table, -t limits one simulation, -U keeps the
# rows of the units that the file UNITS lists)
set -u
self=$(realpath "$0")
cd "$(dirname "$self")/../.."

block=engine
table=""
unit_file=""
jobs=4
limit=60
update=0

# Design, test lists and testbenches of each block. A test list is given with
# the testbench files and top that run its tests.
block_setup() {
  case $block in
    engine)
      table=${table:-dv/mutants/mutants.tsv}
      followup=dv/mutants/followup.tsv
      build=$(realpath -m "${BUILD:-build}/mutants")
      design_top=ina_top
      design_files="rtl/ina.f rtl/ina_sim.f"
      test_lists="dv/tests/top.list|-f dv/tb/ina_tb.f dv/model/ina_fp32_dpi.c|tb"
      ;;
    rdma)
      table=${table:-dv/mutants/rdma_mutants.tsv}
      followup=dv/mutants/rdma_followup.tsv
      build=$(realpath -m "${BUILD:-build}/mutants_rdma")
      design_top=ina_rdma_top
      design_files="rtl/rdma.f rtl/rdma_sim.f"
      test_lists="dv/rdma/tests/top.list|-f dv/rdma/tb/ina_rdma_tb.f|tb
dv/rdma/tests/peer.list|-f dv/rdma/tb/ina_rdma_tb_peer.f|tb_peer"
      ;;
    *)
      echo "unknown block $block (engine or rdma)"
      echo "0 passed, 1 failed"
      exit 1
      ;;
  esac
}

# Worker: one mutant or one baseline test
if [ "${1:-}" = --one ]; then
  kind=$2
  name=$3
  limit=$4
  block=$5
  table=$6
  block_setup
  : "${SIM_CMD:?}" "${SIM_TOP:?}" "${SIM_SEED:?}"

  # Copy of the design and testbench
  fresh_copy() {
    rm -rf "$1"
    mkdir -p "$1"
    cp -r rtl dv "$1/"
  }

  # Runs one test in a copy and prints pass, fail, time-out or no-summary.
  # A non-zero exit or a failed summary line is a fail, which covers the
  # testbench watchdog. A time-out kills nothing.
  run_test() {
    local dir=$1 test=$2 log=$3 args seed rc summary list files top found init options
    if [ "$block" = engine ] && [ "$test" = fp32 ]; then
      args="-f dv/unit/fp32/tb_fp32.f dv/model/ina_fp32_dpi.c $SIM_TOP tb_fp32 $SIM_SEED 1 +seed=1"
    else
      # The first list that names the test gives its testbench
      found=0
      while IFS='|' read -r list files top; do
        if args=$(awk -v name="$test" '$1 == name { $1 = ""; print; found = 1 } END { exit !found }' \
          "$list"); then
          found=1
          break
        fi
      done <<<"$test_lists"
      [ $found -eq 1 ] || {
        echo "unknown test $test" >"$log"
        echo unknown-test
        return
      }
      args=${args//@BUILD@/.}
      seed=$(sed -n 's/.*+seed=\([0-9]*\).*/\1/p' <<<"$args")

      # Random initial state of the design, filled in as the test runner does
      if [[ $args == *@RANDOM_INIT@* ]]; then
        [ -n "${SIM_RANDOM_INIT:-}" ] || {
          echo "no option for a random initial state (SIM_RANDOM_INIT)" >"$log"
          echo unknown-test
          return
        }
        options=${SIM_RANDOM_INIT//@SEED@/${seed:-1}}
        init=${options//@MODULE@/$design_top}
        args=${args//@RANDOM_INIT@/$init}
      fi
      args="$files $SIM_TOP $top $SIM_SEED ${seed:-1} $args"
    fi
    # A livelocked design can print without end, so only the tail of its log is kept
    # shellcheck disable=SC2086
    (cd "$dir" && timeout "$limit" $SIM_CMD $args) 2>&1 | tail -c 4000000 >"$log"
    rc=${PIPESTATUS[0]}
    summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
    if [ $rc -eq 124 ]; then
      echo time-out
    elif [ $rc -ne 0 ] || { [ -n "$summary" ] && ! grep -qE ' 0 failed' <<<"$summary"; }; then
      echo fail
    elif [ -z "$summary" ]; then
      echo no-summary
    else
      echo pass
    fi
  }

  if [ "$kind" = base ]; then
    dir=$build/base/$name
    fresh_copy "$dir"
    outcome=$(run_test "$dir" "$name" "$dir/test.log")
    printf '%s\t%s\n' "$name" "$outcome" >"$build/base/$name.result"
    exit 0
  fi

  id=$name
  dir=$build/$id
  fresh_copy "$dir"
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  IFS=$'\t' read -r _ _ _ file line old new test _ <<<"$row"
  finish() {
    printf '%s\t%s\t%s\t%s\n' "$id" "$1" "$test" "$2" >"$dir/result"
    exit 0
  }

  # The old text must still be on its line, or on exactly one other line
  strip() { sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//'; }
  [ -f "$dir/$file" ] || finish line-gone "no file $file"
  if [ "$(sed -n "${line}p" "$dir/$file" | strip)" = "$old" ]; then
    target=$line
    note=""
  else
    matches=$(strip <"$dir/$file" | awk -v old="$old" '$0 == old { print NR }')
    [ "$(wc -w <<<"$matches")" -eq 1 ] || finish line-gone "old text not on line $line"
    target=$matches
    note="moved to line $target; "
  fi

  # Plant the fault in the copy only, and keep the design beside it for proofs
  mkdir -p "$dir/gold"
  cp -r "$dir/rtl" "$dir/gold/"
  awk -v target="$target" -v new="$new" \
    'NR == target { match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) new; next } { print }' \
    "$dir/$file" >"$dir/mutated.sv"
  mv "$dir/mutated.sv" "$dir/$file"
  # A mutant that does not elaborate kills nothing and leaves the table. A file
  # outside the file lists would leave the design unchanged, and a design that
  # fails alone says nothing of the mutant, so neither is a no-build.
  lists=$(for list in $design_files; do printf -- '-f %s ' "$list"; done)
  # shellcheck disable=SC2086
  grep -qx "$file" $design_files || finish no-baseline "${note}$file is not in $design_files"
  # shellcheck disable=SC2086
  if ! (cd "$dir" && slang --top "$design_top" $lists) >"$dir/build.log" 2>&1; then
    # shellcheck disable=SC2086
    if ! (cd "$dir/gold" && slang --top "$design_top" $lists) >/dev/null 2>&1; then
      finish no-baseline "${note}the design itself does not elaborate"
    fi
    finish no-build "${note}does not elaborate"
  fi

  outcome=$(run_test "$dir" "$test" "$dir/test.log")
  case $outcome in
    fail) finish killed "${note}by $test" ;;
    unknown-test) finish no-baseline "${note}$(head -1 "$dir/test.log")" ;;
  esac
  result=survived
  detail="${note}$test gave $outcome"

  # Follow-ups of a survivor: a further test, a proof of equivalence, or a
  # waiver. An eqy proof runs in this folder (the design is in gold/rtl, the
  # mutant in rtl). A proof job of formal/sby plants its own copy of the mutant
  # and starts both designs from reset, under that script's own time limit.
  if [ -f "$followup" ]; then
    while IFS=$'\t' read -r _ action argument; do
      case $action in
        test)
          extra=$(run_test "$dir" "$argument" "$dir/$argument.log")
          if [ "$extra" = fail ]; then
            result=killed
            detail="${note}by $argument"
          else
            detail="$detail, $argument gave $extra"
          fi
          ;;
        equivalent)
          # The miter jobs plant their mutant from the engine's table
          if [[ $argument == formal/sby/*.sby ]] && [ "$block" != engine ]; then
            false
          elif [[ $argument == formal/sby/*.sby ]]; then
            formal/sby/run_proofs.sh "$dir/proof" "$(basename "$argument" .sby)" \
              >"$dir/proof.log" 2>&1
          else
            (cd "$dir" && timeout "$limit" eqy -f -d eqy -j 1 "$argument") >"$dir/eqy.log" 2>&1
          fi
          if [ $? -eq 0 ]; then
            result=equivalent
            detail="${note}proved by $argument"
          else
            detail="$detail, proof $argument failed"
          fi
          ;;
        waived)
          result=waived
          detail="${note}$argument"
          ;;
      esac
      [ "$result" = survived ] || break
    done < <(awk -F'\t' -v id="$id" '$1 == id' "$followup")
  fi
  finish "$result" "$detail"
fi

while getopts "b:f:U:uj:t:" option; do
  case $option in
    b) block=$OPTARG ;;
    f) table=$OPTARG ;;
    U) unit_file=$OPTARG ;;
    u) update=1 ;;
    j) jobs=$OPTARG ;;
    t) limit=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
block_setup

# Units whose own tests pass. Until the first one joins no row runs, and that
# is not a failure.
units=""
if [ -n "$unit_file" ]; then
  [ -f "$unit_file" ] || {
    echo "no unit list $unit_file"
    echo "0 passed, 1 failed"
    exit 1
  }
  units=$(awk '{ sub(/#.*/, ""); for (i = 1; i <= NF; i++) printf "%s ", $i }' "$unit_file")
  if [ -z "$units" ]; then
    echo "mutants ($block): no unit listed in $unit_file yet, so no row runs"
    exit 0
  fi
fi

[ -f "$table" ] || {
  echo "no mutant table $table"
  echo "0 passed, 1 failed"
  exit 1
}

if [ -z "${SIM_CMD:-}" ] || [ -z "${SIM_TOP:-}" ] || [ -z "${SIM_SEED:-}" ]; then
  echo "SIM_CMD, SIM_TOP and SIM_SEED are not set: run this through make mutants"
  echo "0 passed, 1 failed"
  exit 1
fi
command -v slang >/dev/null || {
  echo "missing tool: slang"
  echo "0 passed, 1 failed"
  exit 1
}

# Rows to run and the tests that they need
if [ $# -gt 0 ]; then
  ids="$*"
else
  ids=$(awk -F'\t' '!/^#/ && $1 != "id" { print $1 }' "$table")
fi
if [ -n "$units" ]; then
  for unit in $units; do
    awk -F'\t' -v unit="$unit" '!/^#/ && $2 == unit { found = 1 } END { exit !found }' "$table" || {
      echo "unit $unit of $unit_file has no row in $table"
      echo "0 passed, 1 failed"
      exit 1
    }
  done
  ids=$(for id in $ids; do
    awk -F'\t' -v id="$id" -v units=" $units" '$1 == id && index(units, " " $2 " ") { print $1 }' "$table"
  done)
  echo "mutants ($block): rows of ${units% }"
fi
tests=$(for id in $ids; do
  awk -F'\t' -v id="$id" '$1 == id { print $8 }' "$table"
  [ -f "$followup" ] && awk -F'\t' -v id="$id" '$1 == id && $2 == "test" { print $3 }' "$followup"
done | sort -u)

rm -rf "$build/base"
mkdir -p "$build/base"
for id in $ids; do rm -f "$build/$id/result"; done
{
  for test in $tests; do echo "base $test"; done
  for id in $ids; do echo "mutant $id"; done
} | xargs -P "$jobs" -L 1 sh -c '"$0" --one "$4" "$5" "$1" "$2" "$3"' "$self" "$limit" "$block" "$table"

# A test that fails on the design itself kills nothing
for test in $tests; do
  outcome=$(cut -f2 "$build/base/$test.result" 2>/dev/null)
  [ "$outcome" = pass ] || echo "BASELINE $test ${outcome:-did not run}"
done

: >"$build/results.tsv"
for id in $ids; do
  if [ -f "$build/$id/result" ]; then
    IFS=$'\t' read -r _ result test detail <"$build/$id/result"
  else
    result=no-baseline
    test=?
    detail="worker did not finish"
  fi
  if [ "$result" = killed ] || [ "$result" = survived ]; then
    for needed in $test $(grep -o 'by [a-z0-9_]*' <<<"$detail" | cut -d' ' -f2); do
      if [ "$(cut -f2 "$build/base/$needed.result" 2>/dev/null)" != pass ]; then
        result=no-baseline
        detail="$needed fails on the design"
      fi
    done
  fi
  printf '%s\t%s\t%s\n' "$id" "$result" "$detail" >>"$build/results.tsv"
  printf '%-11s %s %s\n' "$(tr '[:lower:]' '[:upper:]' <<<"$result")" "$id" "$detail"
done

if [ $update -eq 1 ]; then
  # A kill by a follow-up test names that test
  awk -F'\t' -v OFS='\t' 'FILENAME == ARGV[1] { result[$1] = $2; detail[$1] = $3; next }
    !/^#/ && ($1 in result) {
      $9 = result[$1]
      if ($9 == "killed" && match(detail[$1], /by [a-z0-9_]+/) && substr(detail[$1], RSTART + 3, RLENGTH - 3) != $8)
        $9 = "killed " substr(detail[$1], RSTART, RLENGTH)
    }
    { print }' \
    "$build/results.tsv" "$table" >"$build/table.tsv"
  cat "$build/table.tsv" >"$table"
fi

# Summary: passed counts kills and proofs, failed counts survivors
waivers=0
[ -f "$followup" ] && waivers=$(awk -F'\t' '$2 == "waived"' "$followup" | wc -l)
awk -F'\t' -v waivers="$waivers" '
  { count[$2]++ }
  END {
    passed = count["killed"] + count["equivalent"]
    # A row that does not build or whose line is gone must leave the table
    failed = count["survived"] + count["no-baseline"] + count["no-build"] + count["line-gone"]
    if (waivers > 2) { print "more than two waivers in the follow-ups"; failed++ }
    printf "%d killed, %d equivalent, %d waived, %d no build, %d line gone\n",
      count["killed"], count["equivalent"], count["waived"], count["no-build"], count["line-gone"]
    printf "mutants: %d passed, %d failed\n", passed, failed
    exit failed > 0
  }' "$build/results.tsv"
