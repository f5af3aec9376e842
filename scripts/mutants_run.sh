#!/usr/bin/env bash
# usage: mutants_run.sh [--ci] [ID...]
set -euo pipefail

table=dv/mutants/mutants.tsv
waived=dv/mutants/waived.tsv
ci_units=dv/mutants/ci_units.list
jobs=${MUTANT_JOBS:-$((($(nproc) + 1) / 2))}
export MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-600}

# a copy of FILE with LINE replaced by NEW, keeping its indentation
mutated_copy() {
  local file=$1 line=$2 new=$3
  NEW="$new" awk -v line="$line" 'FNR == line { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
    "$file"
}

# one mutant, or a baseline when file is empty: copy, apply, build and run its test
run_one() {
  local work=$1 id=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local dir=$work/$id outcome result
  mkdir -p "$dir"
  cp -r rtl dv scripts Makefile "$dir"
  if [ -n "$file" ]; then
    if [ "$(sed -n "${line}p" "$dir/$file" | sed -e 's/^[ \t]*//' -e 's/[ \t\r]*$//')" != "$old" ]; then
      echo "line gone" > "$work/$id.outcome"
      return
    fi
    mutated_copy "$dir/$file" "$line" "$new" > "$dir/$file.mutant"
    mv "$dir/$file.mutant" "$dir/$file"
  fi
  if ! make -C "$dir" --no-print-directory "build/test/$test.result" \
    SIM_JOBS=2 TEST_TIMEOUT="$MUTANT_TIMEOUT" > "$dir/make.log" 2>&1; then
    echo "no such test" > "$work/$id.outcome"
    return
  fi
  result=$(cat "$dir/build/test/$test.result")
  case $result in
    pass) outcome=survived ;;
    fail) outcome=killed ;;
    build-error) outcome="build error" ;;
    timeout) outcome=time-out ;;
    *) outcome=$result ;;
  esac
  mkdir -p build/mutants
  cp "$dir/build/test/$test.log" "build/mutants/$id.log"
  echo "$outcome" > "$work/$id.outcome"
  rm -rf "$dir"
}

# a survivor with an eqy script in dv/mutants/eqy is checked for equivalence with the
# original, which eqy reads from rtl/ while the mutated file is its gate
prove_equivalent() {
  local id=$1 file=$2 line=$3 new=$4 dir=build/mutants/eqy/$1
  [ -f "dv/mutants/eqy/$id.eqy" ] || return 1
  rm -rf "$dir"
  mkdir -p "$dir"
  mutated_copy "$file" "$line" "$new" > "$dir/gate.sv"
  cp "dv/mutants/eqy/$id.eqy" "$dir/"
  (cd "$dir" && timeout "$MUTANT_TIMEOUT" eqy -f "$id.eqy" > eqy.log 2>&1) &&
    grep -q 'Successfully proved designs equivalent' "$dir/eqy.log"
}

ci=false
if [ "${1:-}" = --ci ]; then
  ci=true
  shift
fi
[ -f "$table" ] || { echo "missing $table" >&2; exit 1; }

# rows to run
work=$(mktemp -d "${TMPDIR:-/tmp}/gzws-mutants.XXXXXX")
trap 'rm -rf "$work"' EXIT
if $ci; then
  units=$(grep -v -e '^[[:space:]]*#' -e '^[[:space:]]*$' "$ci_units" 2>/dev/null || true)
  if [ -z "$units" ]; then
    echo "no unit enabled for mutants"
    exit 0
  fi
  UNITS="$units" awk -F '\t' 'BEGIN { n = split(ENVIRON["UNITS"], list, /[ \t\n]+/); for (i = 1; i <= n; i++) enabled[list[i]] = 1 }
    NR > 1 { file = $2; sub(/.*\//, "", file); if (file in enabled) print }' "$table" > "$work/rows"
elif [ $# -gt 0 ]; then
  IDS="$*" awk -F '\t' 'BEGIN { n = split(ENVIRON["IDS"], list, / /); for (i = 1; i <= n; i++) wanted[list[i]] = 1 }
    NR > 1 && ($1 in wanted) { print; found[$1] = 1 }
    END { for (id in wanted) if (!(id in found)) { print "no mutant " id " in the table" > "/dev/stderr"; missing = 1 } exit missing }' \
    "$table" > "$work/rows"
else
  awk 'NR > 1' "$table" > "$work/rows"
fi
if [ ! -s "$work/rows" ]; then
  echo "no mutant rows selected from $table"
  $ci && exit 1
  exit 0
fi

# each test must pass unmutated, or its mutants prove nothing
export -f run_one mutated_copy
run_rows() {
  awk -F '\t' '{ for (i = 1; i <= 6; i++) printf "%s%c", (i <= NF ? $i : ""), 0 }' "$1" |
    xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ "$work"
}
cut -f6 "$work/rows" | sort -u | awk '{ print "base-" $1 "\t\t\t\t\t" $1 }' > "$work/baselines"
run_rows "$work/baselines"
: > "$work/runnable"
while IFS=$'\t' read -r id file line old new test; do
  base=$(cat "$work/base-$test.outcome")
  case $base in
    survived) printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$test" >> "$work/runnable" ;;
    killed) echo "test fails unmutated" > "$work/$id.outcome" ;;
    *) echo "test unmutated: $base" > "$work/$id.outcome" ;;
  esac
done < "$work/rows"
[ -s "$work/runnable" ] && run_rows "$work/runnable"

# report
if [ "$(awk -F '\t' 'NR > 1 && $1 != ""' "$waived" 2>/dev/null | wc -l)" -gt 2 ]; then
  echo "more than two mutants waived in $waived" >&2
  exit 1
fi
killed=0
survived=0
not_run=0
unwaived=0
printf '%-6s %-32s %-16s %s\n' id line test outcome
while IFS=$'\t' read -r id file line old new test; do
  outcome=$(cat "$work/$id.outcome")
  case $outcome in
    killed) killed=$((killed + 1)) ;;
    survived)
      survived=$((survived + 1))
      if prove_equivalent "$id" "$file" "$line" "$new"; then
        outcome="survived, proved equivalent by eqy"
      elif awk -F '\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$waived" 2>/dev/null; then
        outcome="survived, waived"
      else
        unwaived=$((unwaived + 1))
      fi
      ;;
    *) not_run=$((not_run + 1)) ;;
  esac
  printf '%-6s %-32s %-16s %s\n' "$id" "$(basename "$file"):$line" "$test" "$outcome"
done < "$work/rows"
echo "logs in build/mutants/"
echo "$killed killed, $survived survived, $not_run not run"
[ "$unwaived" -eq 0 ] && [ "$not_run" -eq 0 ]
