#!/usr/bin/env bash
# usage: mutants_run.sh [ID...]
set -euo pipefail
. "$(dirname "$0")/run_results.sh"

table=dv/mutants/mutants.tsv
waived=dv/mutants/waived.tsv
jobs=${MUTANT_JOBS:-$(nproc)}
# A mutant that hangs a long kernel is caught only by the testbench's cycle watchdog,
# which takes about 11 minutes of processor time for perf_issue_full, and a wall-clock
# time-out is no kill, so the limit is that of make test.
export MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-1800}

# the copies share the object cache of this tree, which make test has filled
export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}

# a copy of FILE with LINE replaced by NEW, keeping its indentation
mutated_copy() {
  local file=$1 line=$2 new=$3
  NEW="$new" awk -v line="$line" 'FNR == line { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
    "$file"
}

# A survivor with an eqy script in dv/mutants/eqy is checked for equivalence with the
# original, which eqy reads from rtl/ while the mutated file is its gate. The check runs
# in the mutant's own job, so the proofs of several survivors run side by side.
prove_equivalent() {
  local id=$1 file=$2 line=$3 new=$4 dir=build/mutants/eqy/$1
  [ -f "dv/mutants/eqy/$id.eqy" ] || return 1
  rm -rf "$dir"
  mkdir -p "$dir"
  mutated_copy "$file" "$line" "$new" > "$dir/gate.sv"
  cp "dv/mutants/eqy/$id.eqy" "$dir/"
  (cd "$dir" && timeout "$MUTANT_TIMEOUT" eqy -j 2 -f "$id.eqy" > eqy.log 2>&1) &&
    grep -q 'Successfully proved designs equivalent' "$dir/eqy.log"
}

# one mutant: copy, apply, build and run its test
run_one() {
  local work=$1 id=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local dir=$work/$id outcome result sim_dir start cpu_start cpu_built cpu_run cpu_end
  mkdir -p "$dir"
  cp -r rtl dv scripts Makefile "$dir"
  if [ "$(sed -n "${line}p" "$dir/$file" | sed -e 's/^[ \t]*//' -e 's/[ \t\r]*$//')" != "$old" ]; then
    echo "line changed, not relocated" > "$work/$id.outcome"
    return
  fi
  mutated_copy "$dir/$file" "$line" "$new" > "$dir/$file.mutant"
  mv "$dir/$file.mutant" "$dir/$file"

  # The binary and the run are made and timed apart. The binary is the prerequisite of the
  # result in make's database, because make -n would run a recipe that calls $(MAKE).
  sim_dir=$(make -C "$dir" --no-print-directory -p -q gzws-no-such-target 2> /dev/null |
    awk -v target="build/test/$test.result:" '$1 == target { sub(/\/built$/, "", $2); print $2; exit }')
  if [ -z "$sim_dir" ]; then
    echo "no such test" > "$work/$id.outcome"
    return
  fi
  start=$SECONDS
  times > "$dir/times"
  cpu_start=$(children_seconds "$dir/times")
  make -C "$dir" --no-print-directory "$sim_dir/built" SIM_JOBS=2 > "$dir/make.log" 2>&1 || true
  times > "$dir/times"
  cpu_built=$(children_seconds "$dir/times")
  if ! make -C "$dir" --no-print-directory "build/test/$test.result" \
    SIM_JOBS=2 TEST_TIMEOUT="$MUTANT_TIMEOUT" >> "$dir/make.log" 2>&1; then
    echo "no such test" > "$work/$id.outcome"
    return
  fi
  times > "$dir/times"
  cpu_run=$(children_seconds "$dir/times")
  result=$(cat "$dir/build/test/$test.result")
  case $result in
    pass)
      outcome=survived
      if prove_equivalent "$id" "$file" "$line" "$new"; then
        outcome=equivalent
      fi
      ;;
    fail) outcome=killed ;;
    build-error) outcome="build error" ;;
    timeout) outcome=time-out ;;
    *) outcome=$result ;;
  esac
  mkdir -p build/mutants
  cp "$dir/build/test/$test.log" "build/mutants/$id.log"
  cp "$dir/$sim_dir/build.log" "build/mutants/$id.build.log" 2> /dev/null || true
  echo "$outcome" > "$work/$id.outcome"

  # build, run and total processor seconds, an eqy check counting in the total, left out
  # when a times output could not be read
  times > "$dir/times"
  cpu_end=$(children_seconds "$dir/times")
  if [ -n "$cpu_start" ] && [ -n "$cpu_built" ] && [ -n "$cpu_run" ] && [ -n "$cpu_end" ]; then
    printf '%d\t%d\t%d\t%d\n' $((cpu_built - cpu_start)) $((cpu_run - cpu_built)) \
      $((cpu_end - cpu_start)) $((SECONDS - start)) > "$work/$id.seconds"
  fi
  rm -rf "$dir"
}

[ -f "$table" ] || { echo "missing $table" >&2; exit 1; }

# rows to run
work=$(mktemp -d "${TMPDIR:-/tmp}/gzws-mutants.XXXXXX")
trap 'rm -rf "$work"' EXIT
if [ $# -gt 0 ]; then
  IDS="$*" awk -F '\t' 'BEGIN { n = split(ENVIRON["IDS"], list, / /); for (i = 1; i <= n; i++) wanted[list[i]] = 1 }
    NR > 1 && ($1 in wanted) { print; found[$1] = 1 }
    END { for (id in wanted) if (!(id in found)) { print "no mutant " id " in the table" > "/dev/stderr"; missing = 1 } exit missing }' \
    "$table" > "$work/rows"
else
  awk 'NR > 1' "$table" > "$work/rows"
fi
if [ ! -s "$work/rows" ]; then
  echo "no mutant rows selected from $table"
  exit 1
fi

# Each test must pass unmutated, or its mutants prove nothing. The unmutated runs are
# those of this tree, so after make test they are not run again.
baselines=()
while read -r test; do
  baselines+=("build/test/$test.result")
done < <(awk -F '\t' '$3 != "gone" { print $6 }' "$work/rows" | sort -u)
make --no-print-directory -k -j "$jobs" "${baselines[@]}" > "$work/baselines.log" 2>&1 || true
: > "$work/runnable"
while IFS=$'\t' read -r id file line old new test; do
  if [ "$line" = gone ]; then
    echo "line gone" > "$work/$id.outcome"
    continue
  fi
  base=$(cat "build/test/$test.result" 2> /dev/null || echo "no such test")
  case $base in
    pass) printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$test" >> "$work/runnable" ;;
    fail) echo "test fails unmutated" > "$work/$id.outcome" ;;
    *) echo "test unmutated: $base" > "$work/$id.outcome" ;;
  esac
done < "$work/rows"

# mutants in parallel, each building with two jobs, those of the slowest tests first
export -f run_one mutated_copy prove_equivalent children_seconds
if [ -s "$work/runnable" ]; then
  while IFS=$'\t' read -r id file line old new test; do
    awk '/Verilator: cpu / { cpu = $4 } END { printf "%d\t", cpu }' "build/test/$test.log"
    printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$test"
  done < "$work/runnable" | sort -t $'\t' -k1,1nr -s | cut -f2- |
    awk -F '\t' '{ for (i = 1; i <= 6; i++) printf "%s%c", (i <= NF ? $i : ""), 0 }' |
    xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ "$work"
fi

# report
if [ "$(awk -F '\t' 'NR > 1 && $1 != ""' "$waived" 2>/dev/null | wc -l)" -gt 2 ]; then
  echo "more than two mutants waived in $waived" >&2
  exit 1
fi
killed=0
equivalent=0
waived_count=0
survived=0
gone=0
not_run=0
# processor seconds of each run mutant, as build, test and total with eqy, and its wall time
mkdir -p build/mutants
printf 'id\ttest\tbuild\ttest run\ttotal\twall\n' > build/mutants/seconds.tsv
printf '%-6s %-32s %-22s %-7s %-7s %s\n' id line test build run outcome
while IFS=$'\t' read -r id file line old new test; do
  outcome=$(cat "$work/$id.outcome" 2> /dev/null || echo "no outcome")
  build_seconds=- run_seconds=-
  if [ -f "$work/$id.seconds" ]; then
    read -r build_seconds run_seconds total_seconds wall_seconds < "$work/$id.seconds"
    printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$test" "$build_seconds" "$run_seconds" "$total_seconds" \
      "$wall_seconds" >> build/mutants/seconds.tsv
  fi
  case $outcome in
    killed) killed=$((killed + 1)) ;;
    equivalent)
      equivalent=$((equivalent + 1))
      outcome="survived, proved equivalent by eqy"
      ;;
    survived)
      if awk -F '\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$waived" 2>/dev/null; then
        waived_count=$((waived_count + 1))
        outcome="survived, waived"
      else
        survived=$((survived + 1))
      fi
      ;;
    "line gone") gone=$((gone + 1)) ;;
    *) not_run=$((not_run + 1)) ;;
  esac
  printf '%-6s %-32s %-22s %-7s %-7s %s\n' "$id" "$(basename "$file"):$line" "$test" "$build_seconds" \
    "$run_seconds" "$outcome"
done < "$work/rows"
awk -F '\t' 'NR > 1 { build += $3; run += $4; total += $5 }
  END { printf "processor time of the mutants: %d s, of which %d s building and %d s running tests\n", total, build, run }' \
  build/mutants/seconds.tsv
echo "logs and build/mutants/seconds.tsv in build/mutants/"
echo "$killed killed, $equivalent proved equivalent, $waived_count waived, $survived survived, $gone gone, $not_run not run"
[ "$survived" -eq 0 ] && [ "$not_run" -eq 0 ]
