#!/usr/bin/env bash
# usage: mutants_draw.sh [COUNT]
set -euo pipefail

count=${1:-30}
table=dv/mutants/mutants.tsv
top_test=${TOP_TEST:-$(awk '/^[[:space:]]*(#|$)/ { next }
  NR == FNR { count[$1]++; next }
  { key = $1; if (count[$1] > 1) key = key "-" ($2 == "" ? 1 : $2) ($3 == "" || $3 == "r" ? "" : "-" $3); print key; exit }' \
  dv/tests/tests.list dv/tests/tests.list 2> /dev/null || true)}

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
function trim(text) {
  sub(/^[ \t]+/, "", text)
  sub(/[ \t\r]+$/, "", text)
  return text
}
AWK

# unit testbenches cover their own unit and the units below it
test_for() {
  local unit
  unit=$(basename "$1" .sv)
  unit=${unit#gzws_}
  case $unit in
    collector | bank_arbiter | regfile) unit=operand ;;
    csr)
      echo csr_basic
      return
      ;;
  esac
  if [ -d "dv/units/$unit" ]; then
    echo "$unit"
  elif [ -n "$top_test" ]; then
    echo "$top_test"
  else
    echo "no top-level test listed in dv/tests/tests.list" >&2
    exit 1
  fi
}

seeded_random() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt < /dev/zero 2> /dev/null
}

mkdir -p "$(dirname "$table")"
[ -f "$table" ] || printf 'id\tfile\tline\told\tnew\ttest\n' > "$table"
rows=$(($(wc -l < "$table") - 1))
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# candidate lines: file, line, kind, operators that apply, text
mapfile -t files < <(ls rtl/gzws_*.sv | grep -v -e '/gzws_pkg.sv$' -e '/gzws_top.sv$')
[ "${#files[@]}" -gt 0 ] || { echo "no unit files in rtl/" >&2; exit 1; }
awk -F '\t' 'NR > 1 { print $2 "\t" $3 }' "$table" > "$work/taken"
awk -v taken_file="$work/taken" "$operators"'
  FILENAME == taken_file { taken[$0] = 1; next }
  {
    text = trim($0)
    if (text == "" || text ~ /^(\/\/|\/\*|\*)/ || text ~ /\/\/|"/) next
    if (text ~ /^(input|output|inout|logic|wire|reg|parameter|localparam|typedef|module|endmodule|import|function|endfunction|task|endtask|genvar|bind|for|`)([^A-Za-z0-9_]|$)/) next
    if (text ~ /(assert|assume|cover|property|\$display|\$error|\$fatal|rst_n)/) next
    if ((FILENAME "\t" FNR) in taken) next
    ops = ""
    for (op = 1; op <= 18; op++) if (mutate(text, op) != "") ops = ops (ops == "" ? "" : ",") op
    if (ops == "") next
    kind = "data"
    if (text ~ /^(end +)?(else +)?if *\(/ || text ~ /^(unique +|priority +)?case[zx]? *\(/) kind = "control"
    target = text
    sub(/^assign +/, "", target)
    if (match(target, / (<=|=) /) && substr(target, 1, RSTART) ~ /(state|valid|enable|ready|busy|pending|stall|flush)/) kind = "control"
    print FILENAME "\t" FNR "\t" kind "\t" ops "\t" text
  }' "$work/taken" "${files[@]}" > "$work/candidates"

# draw half from control lines and half from the rest
control_count=$(((count + 1) / 2))
for kind in control data; do
  want=$control_count
  [ "$kind" = data ] && want=$((count - control_count))
  awk -F '\t' -v kind="$kind" '$3 == kind' "$work/candidates" |
    shuf --random-source=<(seeded_random "gzws-$kind-$rows") -n "$want" >> "$work/drawn" || true
done
[ -s "$work/drawn" ] || { echo "no candidate lines left" >&2; exit 1; }

# one operator per line, chosen from its text
next_id=$(awk -F '\t' 'NR > 1 { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$table")
while IFS=$'\t' read -r file line kind ops text; do
  IFS=, read -ra choices <<< "$ops"
  hash=$(printf '%s:%s:%s' "$file" "$line" "$text" | cksum | cut -d' ' -f1)
  op=${choices[$((hash % ${#choices[@]}))]}
  new=$(TEXT="$text" awk "$operators"' BEGIN { print mutate(ENVIRON["TEXT"], '"$op"') }')
  test_name=$(test_for "$file")
  printf 'M%03d\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$file" "$line" "$text" "$new" "$test_name" >> "$table"
  echo "M$(printf '%03d' "$next_id") $kind $file:$line"
  next_id=$((next_id + 1))
done < <(sort -t $'\t' -k1,1 -k2,2n "$work/drawn")
