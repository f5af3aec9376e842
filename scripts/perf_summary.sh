#!/usr/bin/env bash
# usage: perf_summary.sh KERNEL BUILD KEY...
# one line of issue-rate and collect-latency figures over the runs of one kernel and build
set -uo pipefail

kernel=$1
build=$2
shift 2
known_list=dv/tests/known_failing.list
rates=()
medians=()
tails=()
passed=0
known=0
failing=()

for key in "$@"; do
  log=build/test/$key.log
  result=$(cat "build/test/$key.result" 2> /dev/null || echo not-run)
  rates+=($(sed -n 's/^cycle [0-9]*: .*, \([0-9.]*\) a cycle$/\1/p' "$log" 2> /dev/null))
  medians+=($(sed -n 's/^FIGURE collect_median=\([0-9-]*\) .*/\1/p' "$log" 2> /dev/null))
  tails+=($(sed -n 's/^FIGURE collect_p99=\([0-9-]*\) .*/\1/p' "$log" 2> /dev/null))
  if [ "$result" = pass ]; then
    passed=$((passed + 1))
  elif [ -f "$known_list" ] && awk -v key="$key" '$1 == key { found = 1 } END { exit !found }' "$known_list"; then
    known=$((known + 1))
  else
    failing+=("$key")
  fi
done

# lowest, median and highest, or "missing" when a run printed no figure
spread() {
  local format=$1
  shift
  [ "$#" -eq "$runs" ] || { echo missing; return; }
  printf '%s\n' "$@" | sort -g | awk -v format="$format" '{ value[NR] = $1 } END {
    printf "min " format " median " format " max " format "\n", value[1],
      (value[int((NR + 1) / 2)] + value[int(NR / 2) + 1]) / 2, value[NR] }'
}

runs=$#
printf '%-21s build %-3s issue rate %s, collect median %s, collect 99th percentile %s, %d of %d pass, %d known failing%s\n' \
  "$kernel" "$build" "$(spread %.4f "${rates[@]}")" "$(spread %g "${medians[@]}")" \
  "$(spread %g "${tails[@]}")" "$passed" "$runs" "$known" "${failing[*]:+, failing: ${failing[*]}}"
[ "${#failing[@]}" -eq 0 ]
