#!/usr/bin/env bash
# Appends newly drawn one-line mutants to the mutant table
# Usage: dv/mutants/draw.sh [-b engine|rdma] [-s SEED] [-n COUNT] [-t TABLE]
set -euo pipefail
cd "$(dirname "$0")/../.."

block=engine
seed=1
count=30
table=""
while getopts "b:s:n:t:" option; do
  case $option in
    b) block=$OPTARG ;;
    s) seed=$OPTARG ;;
    n) count=$OPTARG ;;
    t) table=$OPTARG ;;
    *) exit 2 ;;
  esac
done

# Unit files, their class and a first guess at the test that kills a fault
# there. Each row's test is set by hand before the table is committed.
units="ingress commit sched datapath egress ctrl fp common"
file_list=rtl/ina.f
file_class() {
  case $1 in
    */ina_result_store.sv | */ina_ram_1r1w.sv | rtl/datapath/* | rtl/fp/*) echo datapath ;;
    *) echo control ;;
  esac
}
file_test() {
  case $1 in
    rtl/fp/*) echo fp32 ;;
    */ina_classify.sv | */ina_ctrl_counters.sv) echo drops ;;
    */ina_teardown.sv) echo teardown ;;
    */ina_send_queue.sv) echo loss_directed ;;
    */ina_ctrl.sv) echo registers ;;
    */ina_reset_sync.sv) echo reset ;;
    *) echo smoke ;;
  esac
}
unit_files() {
  find "rtl/$1" -name 'ina_*.sv' ! -name '*_chk.sv' ! -name 'ina_pkg.sv' | sort
}

# The transport in place of the engine. Its datapath files are those that move
# payload and headers.
case $block in
  engine)
    table=${table:-dv/mutants/mutants.tsv}
    ;;
  rdma)
    table=${table:-dv/mutants/rdma_mutants.tsv}
    units="rx place responder requester timers tx ctrl common"
    file_list=rtl/rdma.f
    file_class() {
      case $1 in
        */ina_rdma_fetch.sv | */ina_rdma_tx_egress.sv | */ina_rdma_place.sv | */ina_rdma_rx.sv) echo datapath ;;
        *) echo control ;;
      esac
    }
    file_test() {
      case $1 in
        */ina_rdma_ctrl*.sv) echo rdma_registers ;;
        */ina_counter_bank.sv | */ina_rdma_rx.sv) echo rdma_malformed_frames ;;
        */ina_rdma_place.sv) echo rdma_region_violation ;;
        */ina_rdma_timers.sv) echo rdma_retry_exhausted ;;
        */ina_rdma_req_*.sv) echo rdma_sack_holes ;;
        *) echo traffic ;;
      esac
    }
    rdma_files() {
      for pattern in "$@"; do
        find rtl/rdma -name "$pattern" ! -name '*_chk.sv' ! -name '*_pkg.sv'
      done | sort
    }
    unit_files() {
      case $1 in
        responder) rdma_files 'ina_rdma_responder*.sv' 'ina_rdma_resp_*.sv' ;;
        requester) rdma_files 'ina_rdma_requester*.sv' 'ina_rdma_req_*.sv' ;;
        tx) rdma_files 'ina_rdma_tx*.sv' 'ina_rdma_fetch.sv' ;;
        common) echo rtl/common/ina_counter_bank.sv ;;
        *) rdma_files "ina_rdma_$1*.sv" ;;
      esac
    }
    ;;
  *)
    echo "unknown block $block (engine or rdma)" >&2
    exit 2
    ;;
esac

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Random bytes for shuf, one stream per draw step so that a seed repeats a draw
stream() {
  perl -e 'srand($ARGV[0]); print pack("C*", map { int rand 256 } 1 .. 65536)' \
    "$((seed * 1000 + $1))" >"$work/random"
  echo "$work/random"
}

# Operators, each applied where it first fits on the line:
#   invert     if (c)         -> if (!(c))
#   and_or     &&             -> ||
#   or_and     ||             -> &&
#   eq_ne      == or !=       -> != or ==
#   relation   < > >=         -> <= >= >
#   constant   a literal      -> the literal plus one (minus one at its top)
#   bit_index  x[k]           -> x[k-1] (x[1] for k = 0)
#   stuck      lhs = rhs;     -> lhs = '0; ('1 where rhs is already zero)
#   or_drop    a | b, a || b  -> a
# A line gets one operator, drawn from those that fit. Nearly every line is an
# assignment, so stuck is taken only where nothing else fits.
# "list" names the operators that change a line, "apply OP" prints the result.
read -r -d '' operators <<'PERL' || true
use strict;
use warnings;

sub balanced {
  my $depth = 0;
  for my $c (split //, shift) {
    $depth++ if $c eq '(';
    $depth-- if $c eq ')';
    return 0 if $depth < 0;
  }
  return $depth == 0;
}

sub bracket_depth {
  my ($text, $position) = @_;
  my $prefix = substr($text, 0, $position);
  return ($prefix =~ tr/[//) - ($prefix =~ tr/]//);
}

sub literal_step {
  my ($text) = @_;
  while ($text =~ /(?<![\w'.])(?:(\d+)'([sS]?)([dhb])([0-9a-fA-F_]+)|(\d+)(?![\w'.]))/g) {
    my ($start, $end) = ($-[0], $+[0]);
    next if bracket_depth($text, $start) > 0;
    my $replacement;
    if (defined $1) {
      my ($width, $signed, $base, $digits) = ($1, $2, $3, $4);
      $digits =~ s/_//g;
      my $value = $base eq 'd' ? $digits : $base eq 'h' ? hex($digits) : oct("0b$digits");
      my $top = $width >= 48 ? 2**48 : 2**$width - 1;
      $value = $value < $top ? $value + 1 : $value - 1;
      $replacement = "$width'$signed" . ($base eq 'b' ? 'b' . sprintf("%0${width}b", $value)
                   : $base eq 'h' ? 'h' . sprintf("%x", $value) : "d$value");
    } else {
      $replacement = $5 + 1;
    }
    return substr($text, 0, $start) . $replacement . substr($text, $end);
  }
  return undef;
}

my %apply = (
  invert => sub {
    my ($t) = @_;
    return undef unless $t =~ /^((?:end\s+else\s+|else\s+)?if\s*)\((.*)\)(\s*begin)?$/;
    my ($head, $condition, $tail) = ($1, $2, $3 // '');
    return balanced($condition) ? "$head(!($condition))$tail" : undef;
  },
  and_or => sub { my ($t) = @_; $t =~ s/&&/||/ ? $t : undef },
  or_and => sub { my ($t) = @_; $t =~ s/\|\|/&&/ ? $t : undef },
  eq_ne => sub {
    my ($t) = @_;
    return undef unless $t =~ /(?<![=!<>])(==|!=)(?!=)/;
    my $swap = $1 eq '==' ? '!=' : '==';
    substr($t, $-[0], 2) = $swap;
    return $t;
  },
  relation => sub {
    my ($t) = @_;
    return undef unless $t =~ /(?<![<>=!-])(?:(<)(?![<=])|(>=)|(>)(?![>=]))/;
    my ($start, $length) = ($-[0], $+[0] - $-[0]);
    my $swap = defined $1 ? '<=' : defined $2 ? '>' : '>=';
    substr($t, $start, $length) = $swap;
    return $t;
  },
  constant => sub { literal_step($_[0]) },
  bit_index => sub {
    my ($t) = @_;
    return undef unless $t =~ /(?<=[\w\]])\[(\d+)\]/;
    my $index = $1 > 0 ? $1 - 1 : 1;
    substr($t, $-[0], $+[0] - $-[0]) = "[$index]";
    return $t;
  },
  stuck => sub {
    my ($t) = @_;
    return undef unless $t =~ /^((?:assign\s+)?[A-Za-z_][\w.\[\]:+\-* ]*?\s*(?:<=|=)\s*)(.+);$/;
    my ($left, $right) = ($1, $2);
    my $stuck = $right =~ /^(?:'0|0|\d+'[bdh]0+)$/ ? "'1" : "'0";
    return "$left$stuck;";
  },
  or_drop => sub {
    my ($t) = @_;
    my $operand = qr/[!~]?[A-Za-z_][\w.]*(?:\[[^\[\]]*\])*(?:\.\w+(?:\[[^\[\]]*\])*)*/;
    return $t =~ s/(?<=[\w\])])\s*\|\|?\s*$operand(?=\s*(?:[)|;?:,}]|$))// ? $t : undef;
  },
);
my @order = qw(invert and_or or_and eq_ne relation constant bit_index stuck or_drop);

my ($mode, $operator) = @ARGV;
while (my $line = <STDIN>) {
  chomp $line;
  if ($mode eq 'list') {
    my @fits = grep { my $new = $apply{$_}->($line); defined $new && $new ne $line } @order;
    @fits = grep { $_ ne 'stuck' } @fits if @fits > 1;
    print join(' ', @fits), "\n";
  } else {
    print $apply{$operator}->($line), "\n";
  }
}
PERL

# Candidate lines of one file, as "line<TAB>text" without the indentation.
# Comments, declarations, port lists, instance connections, loop headers and
# lines with a trailing comment are never drawn, nor are the checkers, the
# package and the macro model, which unit_files leaves out.
candidates() {
  awk '
    function strip(text) { sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text); return text }
    {
      text = strip($0)
      if (in_comment) { if (text ~ /\*\//) in_comment = 0; next }
      if (text ~ /^\/\*/ && text !~ /\*\//) { in_comment = 1; next }
      if (text == "" || text ~ /\/\/|\/\*/) next
      if (text ~ /^module[ \t]/) { in_header = 1 }
      if (in_header) { if (text ~ /^\);/) in_header = 0; next }
      if (text ~ /^(import|package|endmodule|function|endfunction|task|endtask|typedef|localparam|parameter|genvar|generate|endgenerate|for|foreach|input|output|inout|always_ff|always_comb|always|initial|case|unique|priority|assert|assume|cover|`)([ \t(@;:]|$)/) next
      if (text ~ /^(logic|wire|reg|bit|byte|int|integer|shortint|longint|var|automatic|[a-z][a-z0-9_]*_t)([ \t\[;]|$)/) next
      if (text ~ /^\./ || text ~ /^[a-z][a-z0-9_]*[ \t]+(#[ \t]*\(|u_[a-z0-9_]+[ \t]*\()/ || text ~ /^\)[ \t]+u_/) next
      if (text ~ /\$(display|error|fatal|warning|info)/) next
      print FNR "\t" text
    }' "$1"
}

# Candidates of every unit with the operators that fit them
: >"$work/pool"
for unit in $units; do
  for file in $(unit_files "$unit"); do
    grep -qx "$file" "$file_list" || echo "warning: $file is not in $file_list, so its rows will not build" >&2
    class=$(file_class "$file")
    candidates "$file" >"$work/lines"
    cut -f2 "$work/lines" | perl -e "$operators" list >"$work/fits"
    paste "$work/lines" "$work/fits" | awk -F'\t' -v unit="$unit" -v class="$class" -v file="$file" \
      '$3 != "" { print unit "\t" class "\t" file "\t" $1 "\t" $2 "\t" $3 }' >>"$work/pool"
  done
done

# Lines that the table already holds, by number or by text
touch "$table"
if [ ! -s "$table" ]; then
  {
    echo "# Mutant table. Every row is a deliberate test bug, planted by run.sh only in a"
    echo "# scratch copy of the RTL and never in the design itself. Rows are drawn by"
    echo "# draw.sh and only ever appended. A row leaves only when its line is gone or"
    echo "# its mutant does not build, and run.sh changes the result column alone."
    printf 'id\tunit\tclass\tfile\tline\told\tnew\ttest\tresult\n'
  } >"$table"
fi
awk -F'\t' '!/^#/ && $1 != "id" { print $4 "\t" $5; print $4 "\t" $6 }' "$table" >"$work/taken"
awk -F'\t' 'FILENAME == ARGV[1] { taken[$1 "\t" $2] = 1; next }
  !(($3 "\t" $4) in taken) && !(($3 "\t" $5) in taken)' "$work/taken" "$work/pool" >"$work/free"
last_id=$(awk -F'\t' '!/^#/ && $1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")

# Rows per unit and class. The table stays half control, each class shares its
# new rows by candidate lines, and a unit without a row in the table takes one
# from the largest share.
awk -F'\t' '!/^#/ && $1 != "id" { print $2 "\t" $3 }' "$table" >"$work/held"
awk -F'\t' -v count="$count" -v units="$units" '
  FILENAME == ARGV[1] { held[$2]++; held_unit[$1]++; next }
  { lines[$1, $2]++; total[$2]++ }
  END {
    split(units, names, " ")
    quota["control"] = int((held["control"] + held["datapath"] + count) / 2) - held["control"]
    if (quota["control"] < 0) quota["control"] = 0
    if (quota["control"] > count) quota["control"] = count
    quota["datapath"] = count - quota["control"]
    for (c in quota) {
      given = 0
      for (i in names) {
        share = total[c] ? quota[c] * lines[names[i], c] / total[c] : 0
        rows[names[i], c] = int(share)
        left[names[i], c] = share - int(share)
        given += int(share)
      }
      while (given < quota[c]) {
        best = ""
        for (i in names) if (best == "" || left[names[i], c] > left[best, c]) best = names[i]
        rows[best, c]++; left[best, c] = -1; given++
      }
    }
    for (i in names) {
      u = names[i]
      if (held_unit[u] || rows[u, "control"] + rows[u, "datapath"] > 0) continue
      first = lines[u, "control"] >= lines[u, "datapath"] ? "control" : "datapath"
      second = first == "control" ? "datapath" : "control"
      split(first " " second, order, " ")
      for (k = 1; k <= 2; k++) {
        c = order[k]
        if (!lines[u, c]) continue
        donor = ""
        for (j in names) if (donor == "" || rows[names[j], c] > rows[donor, c]) donor = names[j]
        if (rows[donor, c] == 0) continue
        rows[donor, c]--; rows[u, c]++
        break
      }
    }
    for (i in names) for (c in quota) if (rows[names[i], c]) print names[i] "\t" c "\t" rows[names[i], c]
  }' "$work/held" "$work/free" >"$work/quota"

# Draw the lines, then one operator for each
: >"$work/rows"
step=0
id=$last_id
while IFS=$'\t' read -r unit class rows; do
  step=$((step + 1))
  awk -F'\t' -v unit="$unit" -v class="$class" '$1 == unit && $2 == class' "$work/free" |
    shuf -n "$rows" --random-source="$(stream "$step")" >"$work/drawn"
  while IFS=$'\t' read -r _ _ file line text fits; do
    step=$((step + 1))
    operator=$(tr ' ' '\n' <<<"$fits" | shuf -n 1 --random-source="$(stream "$step")")
    new=$(perl -e "$operators" apply "$operator" <<<"$text")
    id=$((id + 1))
    printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\tnot run\n' "$id" "$unit" "$class" "$file" "$line" \
      "$text" "$new" "$(file_test "$file")" >>"$work/rows"
  done <"$work/drawn"
done <"$work/quota"

# Each draw notes its seed above its rows, so that it can be repeated
if [ "$id" -gt "$last_id" ]; then
  {
    printf '# Rows m%02d to m%02d: draw.sh -b %s -s %s -n %s\n' "$((last_id + 1))" "$id" "$block" "$seed" "$count"
    cat "$work/rows"
  } >>"$table"
fi

echo "drew $((id - last_id)) rows into $table (seed $seed)"
