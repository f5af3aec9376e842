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
fallback_test=random_mixed
# a test that took longer in its last run is not chosen, so make mutants keeps its CI time
test_cpu_limit=${MUTANT_TEST_CPU:-120}

# fault operators, tried in this order
read -r -d '' operators <<'AWK' || true
function replace_first(text, pattern, old_length, replacement) {
  if (!match(text, pattern)) return ""
  return substr(text, 1, RSTART - 1) replacement substr(text, RSTART + old_length)
}
function drop_first(text, pattern) {
  if (!match(text, pattern)) return ""
  return substr(text, 1, RSTART - 1) substr(text, RSTART + 1)
}
function add_to_index(text,    inner) {
  if (!match(text, /\[[A-Za-z_][A-Za-z0-9_.]*\]/)) return ""
  inner = substr(text, RSTART + 1, RLENGTH - 2)
  return substr(text, 1, RSTART - 1) "[" inner " + 1]" substr(text, RSTART + RLENGTH)
}
function mutate(text, op) {
  if (op == 1) return replace_first(text, "==", 2, "!=")
  if (op == 2) return replace_first(text, "!=", 2, "==")
  if (op == 3) return replace_first(text, "&&", 2, "||")
  if (op == 4) return replace_first(text, "[|][|]", 2, "&&")
  if (op == 5) return replace_first(text, " [+] ", 3, " - ")
  if (op == 6) return replace_first(text, " - ", 3, " + ")
  if (op == 7) return replace_first(text, "1'b1", 4, "1'b0")
  if (op == 8) return replace_first(text, "1'b0", 4, "1'b1")
  if (op == 9) return drop_first(text, "~[A-Za-z_(]")
  if (op == 10) return drop_first(text, "![A-Za-z_(]")
  if (op == 11) return replace_first(text, " < ", 3, " <= ")
  if (op == 12) return replace_first(text, " > ", 3, " >= ")
  if (op == 13) return replace_first(text, " >= ", 4, " > ")
  if (op == 14) return replace_first(text, "'0", 2, "'1")
  if (op == 15) return replace_first(text, "'1", 2, "'0")
  if (op == 16) return replace_first(text, " & ", 3, " | ")
  if (op == 17) return replace_first(text, " [|] ", 3, " & ")
  if (op == 18) return add_to_index(text)
  return ""
}
function kind_of(text,    target) {
  if (text ~ /^(end +)?(else +)?if *\(/ || text ~ /^(unique +|priority +)?case[zx]? *\(/) return "control"
  target = text
  sub(/^assign +/, "", target)
  if (match(target, / (<=|=) /) && substr(target, 1, RSTART) ~ /(state|valid|enable|ready|busy|pending|stall|flush)/) return "control"
  return "data"
}
function trim(text) {
  sub(/^[ \t]+/, "", text)
  sub(/[ \t\r]+$/, "", text)
  return text
}
AWK

# The test of a line is the one that runs its innermost statement block most often in
# the coverage data of the last make test, and the unit testbench when it runs the line
# at all. A line outside procedural code goes to the unit testbench or the fallback test.
test_for() {
  local file=$1 line=$2 unit
  unit=$(basename "$file" .sv)
  unit=${unit#gzws_}
  case $unit in
    collector | bank_arbiter | regfile) unit=operand ;;
    reconv_stack | reconv_barrier | reconv_report | reconv_merge) unit=reconv ;;
  esac
  [ -d "dv/units/$unit" ] || unit=
  awk -v file="$file" -v line="$line" -v unit="$unit" -v fallback="${unit:-$fallback_test}" \
    -v slow_file="$work/slow" '
    FILENAME == slow_file { slow[$0] = 1; next }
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

seeded_random() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt < /dev/zero 2> /dev/null
}

mkdir -p "$(dirname "$table")"
[ -f "$table" ] || printf 'id\tfile\tline\told\tnew\ttest\n' > "$table"
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# A row whose old text has left its line moves to the one other line of its file that
# holds the text. When there is none or more than one, its line becomes "gone" and the
# row stays, so no id is reused and the run reports it.
awk -F '\t' -v OFS='\t' "$operators"'
  NR == 1 || $3 == "gone" { print; next }
  {
    file = $2
    if (!(file in loaded)) {
      loaded[file] = 1
      count = 0
      while ((getline text < file) > 0) source[file, ++count] = trim(text)
      close(file)
      lines[file] = count
    }
    if (source[file, $3] == $4) { print; next }
    found = 0
    for (n = 1; n <= lines[file]; n++) if (source[file, n] == $4) { found++; at = n }
    if (found == 1) {
      print $1 " moved from line " $3 " to " at > "/dev/stderr"
      $3 = at
      print
    } else {
      print $1 " is gone from " file > "/dev/stderr"
      $3 = "gone"
      print
    }
  }' "$table" > "$work/table"
cp "$work/table" "$table"
rows=$(($(wc -l < "$table") - 1))
count=$((size - rows))
if [ "$count" -le 0 ]; then
  echo "the table holds $rows rows"
  exit 0
fi
if ! ls build/test/*.dat > /dev/null 2>&1; then
  echo "no coverage data in build/test, run make test first" >&2
  exit 1
fi

# candidate lines: file, line, kind, operators that apply, text
if [ $# -gt 0 ]; then
  files=("$@")
else
  mapfile -t files < <(ls rtl/gzws_*.sv | grep -v -e '/gzws_pkg.sv$' -e '/gzws_top.sv$')
fi
[ "${#files[@]}" -gt 0 ] || { echo "no unit files in rtl/" >&2; exit 1; }
for file in "${files[@]}"; do
  [ -f "$file" ] || { echo "no file $file" >&2; exit 1; }
done
awk -F '\t' 'NR > 1 { print $2 "\t" $3 }' "$table" > "$work/taken"

# with --since, only lines added or changed after REV are drawn
: > "$work/changed"
if [ -n "$since" ]; then
  for file in "${files[@]}"; do
    git diff -U0 "$since" -- "$file" | awk -v file="$file" '
      /^@@/ {
        split(substr($3, 2), range, ",")
        count = (range[2] == "" ? 1 : range[2] + 0)
        for (n = range[1]; n < range[1] + count; n++) print file "\t" n
      }'
  done > "$work/changed"
  [ -s "$work/changed" ] || { echo "no lines changed since $since" >&2; exit 1; }
fi
awk -v taken_file="$work/taken" -v changed_file="$work/changed" "$operators"'
  FILENAME == taken_file { taken[$0] = 1; next }
  FILENAME == changed_file { changed[$0] = 1; limited = 1; next }
  {
    if (limited && !((FILENAME "\t" FNR) in changed)) next
    text = trim($0)
    if (text == "" || text ~ /^(\/\/|\/\*|\*)/ || text ~ /\/\/|"/) next
    if (text ~ /^(input|output|inout|logic|wire|reg|parameter|localparam|typedef|module|endmodule|import|function|endfunction|task|endtask|genvar|bind|for|`)([^A-Za-z0-9_]|$)/) next
    if (text ~ /(assert|assume|cover|property|\$display|\$error|\$fatal|rst_n)/) next
    if ((FILENAME "\t" FNR) in taken) next
    ops = ""
    for (op = 1; op <= 18; op++) if (mutate(text, op) != "") ops = ops (ops == "" ? "" : ",") op
    if (ops == "") next
    print FILENAME "\t" FNR "\t" kind_of(text) "\t" ops "\t" text
  }' "$work/taken" "$work/changed" "${files[@]}" > "$work/candidates"

# Draw so that half the table is control logic, and spread the rows over the files by
# taking each next line from the file with the fewest rows so far.
control_now=$(awk -F '\t' "$operators"' NR > 1 && kind_of($4) == "control"' "$table" | wc -l)
control_count=$(((size + 1) / 2 - control_now))
[ "$control_count" -lt 0 ] && control_count=0
[ "$control_count" -gt "$count" ] && control_count=$count
awk -F '\t' 'NR > 1 { print $2 }' "$table" > "$work/files"
for kind in control data; do
  want=$control_count
  [ "$kind" = data ] && want=$((count - control_count))
  awk -F '\t' -v kind="$kind" '$3 == kind' "$work/candidates" |
    shuf --random-source=<(seeded_random "gzws-$kind-$rows") |
    awk -F '\t' -v want="$want" -v files="$work/files" '
      BEGIN { while ((getline file < files) > 0) taken[file]++ }
      {
        if (!($1 in queued)) order[++files_seen] = $1
        queue[$1, ++queued[$1]] = $0
      }
      END {
        for (drawn = 0; drawn < want; drawn++) {
          pick = ""
          for (i = 1; i <= files_seen; i++) {
            file = order[i]
            if (used[file] < queued[file] && (pick == "" || taken[file] < taken[pick])) pick = file
          }
          if (pick == "") break
          print queue[pick, ++used[pick]]
          taken[pick]++
        }
      }' >> "$work/drawn"
done
[ -s "$work/drawn" ] || { echo "no candidate lines left" >&2; exit 1; }

# tests too slow to be chosen, from the processor time that Verilator reports
for log in build/test/*.log; do
  awk -v limit="$test_cpu_limit" '/Verilator: cpu / { cpu = $4 } END { exit !(cpu > limit) }' "$log" &&
    basename "$log" .log
done > "$work/slow" || true

# one operator per line, chosen from its text
next_id=$(awk -F '\t' 'NR > 1 { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$table")
while IFS=$'\t' read -r file line kind ops text; do
  IFS=, read -ra choices <<< "$ops"
  hash=$(printf '%s:%s:%s' "$file" "$line" "$text" | cksum | cut -d' ' -f1)
  op=${choices[$((hash % ${#choices[@]}))]}
  new=$(TEXT="$text" awk "$operators"' BEGIN { print mutate(ENVIRON["TEXT"], '"$op"') }')
  test_name=$(test_for "$file" "$line")
  printf 'M%03d\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$file" "$line" "$text" "$new" "$test_name" >> "$table"
  echo "M$(printf '%03d' "$next_id") $kind $file:$line"
  next_id=$((next_id + 1))
done < <(sort -t $'\t' -k1,1 -k2,2n "$work/drawn")
