#!/usr/bin/env bash
# usage: mutants_draw.sh [--since REV] [SIZE [FILE...]]
set -euo pipefail

since=
if [ "${1:-}" = --since ]; then
  since=$2
  shift 2
fi
size=${1:-30}
[ $# -gt 0 ] && shift
table=dv/mutants/mutants.tsv
# a test that took longer in its last run is not chosen, so make mutants keeps its CI time
test_cpu_limit=${MUTANT_TEST_CPU:-120}
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
[ -f "$table" ] || printf 'id\tfile\tline\told\tnew\ttest\n' > "$table"

trimmed() {
  sed -e 's/^[ \t]*//' -e 's/[ \t\r]*$//' "$1" 2> /dev/null || true
}

# A row whose old text has left its line moves to the one other line of its file that
# holds the text. When there is none or more than one, its line becomes "gone" and the
# row stays, so no id is reused and the run reports it.
head -n 1 "$table" > "$work/table"
tail -n +2 "$table" | while IFS=$'\t' read -r id file line old new test; do
  if [ "$line" != gone ] && [ "$(trimmed "$file" | sed -n "${line}p")" != "$old" ]; then
    at=$(trimmed "$file" | grep -nFx -- "$old" | cut -d: -f1 || true)
    if [ -n "$at" ] && [ "$(wc -l <<< "$at")" -eq 1 ]; then
      echo "$id moved from line $line to $at" >&2
      line=$at
    else
      echo "$id is gone from $file" >&2
      line=gone
    fi
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$test"
done >> "$work/table"
cp "$work/table" "$table"
rows=$(($(wc -l < "$table") - 1))
count=$((size - rows))
if [ "$count" -le 0 ]; then
  echo "the table holds $rows rows"
  exit 0
fi
ls build/test/*.dat > /dev/null 2>&1 || { echo "no coverage data in build/test, run make test first" >&2; exit 1; }

if [ $# -gt 0 ]; then
  files=("$@")
else
  mapfile -t files < <(ls rtl/gzws_*.sv | grep -v -e '/gzws_pkg.sv$' -e '/gzws_top.sv$')
fi
[ "${#files[@]}" -gt 0 ] || { echo "no unit files in rtl/" >&2; exit 1; }
ls "${files[@]}" > /dev/null

# with --since, only lines added or changed after REV are drawn
: > "$work/changed"
if [ -n "$since" ]; then
  for file in "${files[@]}"; do
    git diff -U0 "$since" -- "$file" |
      awk -v file="$file" '/^@@/ { split(substr($3, 2), range, ","); count = (range[2] == "" ? 1 : range[2])
        for (n = range[1]; n < range[1] + count; n++) print file "\t" n }'
  done > "$work/changed"
  [ -s "$work/changed" ] || { echo "no lines changed since $since" >&2; exit 1; }
fi

# Fault operators, tried in this order. Each replaces the first match of its pattern,
# except that the inversions drop the leading ~ or ! and the index operator adds one.
read -r -d '' operators <<'AWK' || true
BEGIN {
  split("==@!=@&&@[|][|]@ [+] @ - @1'b1@1'b0@~[A-Za-z_(]@![A-Za-z_(]@ < @ > @ >= @'0@'1@ & @ [|] @\\[[A-Za-z_][A-Za-z0-9_.]*\\]", from, "@")
  split("!=@==@||@&&@ - @ + @1'b0@1'b1@@@ <= @ >= @ > @'1@'0@ | @ & @", to, "@")
}
function mutate(text, op,    piece) {
  if (!match(text, from[op])) return ""
  piece = to[op]
  if (op == 9 || op == 10) piece = substr(text, RSTART + 1, RLENGTH - 1)
  if (op == 18) piece = substr(text, RSTART, RLENGTH - 1) " + 1]"
  return substr(text, 1, RSTART - 1) piece substr(text, RSTART + RLENGTH)
}
function kind_of(text,    target) {
  if (text ~ /^(end +)?(else +)?if *\(/ || text ~ /^(unique +|priority +)?case[zx]? *\(/) return "control"
  target = text
  sub(/^assign +/, "", target)
  if (match(target, / (<=|=) /) && substr(target, 1, RSTART) ~ /(state|valid|enable|ready|busy|pending|stall|flush)/) return "control"
  return "data"
}
AWK

# candidate lines: file, line, kind, operators that apply, text
cut -f 2,3 "$table" > "$work/taken"
for file in "${files[@]}"; do
  trimmed "$file" | awk -v file="$file" '{ print file "\t" NR "\t" $0 }'
done | awk -F '\t' -v OFS='\t' "$operators"'
  FILENAME == ARGV[1] { taken[$1 FS $2] = 1; next }
  FILENAME == ARGV[2] { changed[$1 FS $2] = 1; limited = 1; next }
  limited && !(($1 FS $2) in changed) || ($1 FS $2) in taken { next }
  {
    text = substr($0, length($1 FS $2 FS) + 1)
    if (text == "" || text ~ /^(\/\/|\/\*|\*)/ || text ~ /\/\/|"/) next
    if (text ~ /^(input|output|inout|logic|wire|reg|parameter|localparam|typedef|module|endmodule|import|function|endfunction|task|endtask|genvar|bind|for|`)([^A-Za-z0-9_]|$)/) next
    if (text ~ /(assert|assume|cover|property|\$display|\$error|\$fatal|rst_n)/) next
    ops = ""
    for (op = 1; op <= 18; op++) if (mutate(text, op) != "") ops = ops (ops == "" ? "" : ",") op
    if (ops != "") print $1, $2, kind_of(text), ops, text
  }' "$work/taken" "$work/changed" - > "$work/candidates"

# Draw so that half the table is control logic, and spread the rows over the files by
# taking each next line from the file with the fewest rows so far (ties go to the file
# that comes first in the shuffle).
control_now=$(tail -n +2 "$table" | cut -f 4 | awk "$operators"' kind_of($0) == "control"' | wc -l)
control_count=$(((size + 1) / 2 - control_now))
[ "$control_count" -lt 0 ] && control_count=0
[ "$control_count" -gt "$count" ] && control_count=$count
for kind in control data; do
  want=$control_count
  [ "$kind" = data ] && want=$((count - control_count))
  awk -F '\t' -v kind="$kind" '$3 == kind' "$work/candidates" |
    shuf --random-source=<(openssl enc -aes-256-ctr -pass pass:"gzws-$kind-$rows" -nosalt < /dev/zero 2> /dev/null) |
    awk -F '\t' -v table="$table" '
      BEGIN { while ((getline row < table) > 0) { split(row, field, "\t"); rows[field[2]]++ } }
      !($1 in order) { order[$1] = ++files }
      { print rows[$1] + used[$1]++ "\t" order[$1] "\t" $0 }' |
    sort -t $'\t' -k1,1n -k2,2n | awk -v want="$want" 'NR <= want' | cut -f 3- >> "$work/drawn"
done
[ -s "$work/drawn" ] || { echo "no candidate lines left" >&2; exit 1; }

# tests too slow to be chosen, from the processor time that Verilator reports
for log in build/test/*.log; do
  awk -v limit="$test_cpu_limit" '/Verilator: cpu / { cpu = $4 } END { exit !(cpu > limit) }' "$log" &&
    basename "$log" .log
done > "$work/slow" || true

# The test of a line is the one that runs its innermost statement block most often in
# the coverage data of the last make test, and the unit testbench when it runs the line
# at all. A line outside procedural code goes to the unit testbench or to random_mixed.
# The L1 core testbench covers the tags, MSHR, fill and data units of the load-store unit.
test_for() {
  local file=$1 line=$2 unit
  unit=$(basename "$file" .sv)
  unit=${unit#gzws_}
  case $unit in
    collector | bank_arbiter | regfile) unit=operand ;;
    reconv_stack | reconv_barrier | reconv_report | reconv_merge) unit=reconv ;;
    lsu_tags | lsu_mshr | lsu_fill | lsu_data) unit=lsu_core ;;
  esac
  [ -d "dv/units/$unit" ] || unit=
  awk -v file="$file" -v line="$line" -v unit="$unit" -v fallback="${unit:-random_mixed}" '
    FILENAME == ARGV[1] { slow[$0] = 1; next }
    FNR == 1 { test = FILENAME; sub(/.*\//, "", test); sub(/\.dat$/, "", test) }
    test in slow { nextfile }
    index($0, "\001f\002" file "\001") && match($0, /\001S\002[0-9]+(-[0-9]+)?/) {
      split(substr($0, RSTART + 3, RLENGTH - 3), range, "-")
      first = range[1] + 0
      last = (range[2] == "" ? first : range[2]) + 0
      if (line < first || line > last || first < start[test]) next
      if (first > start[test]) { start[test] = first; runs[test] = 0 }
      if ($NF + 0 > runs[test]) runs[test] = $NF + 0
      if (first > innermost) innermost = first
    }
    END {
      for (test in runs) {
        if (start[test] != innermost || runs[test] == 0) continue
        if (test == unit) { best = unit; break }
        if (runs[test] > most || runs[test] == most && test < best) { best = test; most = runs[test] }
      }
      print (best == "" ? fallback : best)
    }' "$work/slow" build/test/*.dat
}

# one operator per line, chosen from its text
last_id=$(tail -n +2 "$table" | cut -f 1 | tr -d M | sort -n | tail -n 1)
next_id=$((10#${last_id:-0}))
sort -t $'\t' -k1,1 -k2,2n "$work/drawn" | while IFS=$'\t' read -r file line kind ops text; do
  IFS=, read -ra choices <<< "$ops"
  hash=$(printf '%s:%s:%s' "$file" "$line" "$text" | cksum | cut -d' ' -f1)
  op=${choices[$((hash % ${#choices[@]}))]}
  new=$(TEXT="$text" awk "$operators"' BEGIN { print mutate(ENVIRON["TEXT"], '"$op"') }')
  next_id=$((next_id + 1))
  printf 'M%03d\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$file" "$line" "$text" "$new" "$(test_for "$file" "$line")" >> "$table"
  echo "M$(printf '%03d' "$next_id") $kind $file:$line"
done
