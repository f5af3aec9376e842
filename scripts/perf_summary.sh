#!/usr/bin/env bash
# usage: perf_summary.sh KERNEL BUILD KEY...
# one line of issue-rate and collect-latency figures over the runs of one kernel and build
set -uo pipefail
. "$(dirname "$0")/run_results.sh"

kernel=$1
build=$2
shift 2
rates=()
medians=()
tails=()
failing=()

for key in "$@"; do
  log=build/test/$key.log
  count_run "$key"
  rates+=($(sed -n 's/^cycle [0-9]*: .*, \([0-9.]*\) a cycle$/\1/p' "$log" 2> /dev/null))
  medians+=($(sed -n 's/^FIGURE collect_median=\([0-9-]*\) .*/\1/p' "$log" 2> /dev/null))
  tails+=($(sed -n 's/^FIGURE collect_p99=\([0-9-]*\) .*/\1/p' "$log" 2> /dev/null))
  [ "$counted" = failed ] && failing+=("$key")
done

# Lowest, median and highest over the runs that printed the figure. A run stopped by an
# assertion or a time-out prints no collect-latency figure, so that count is given.
spread() {
  local format=$1
  shift
  [ "$#" -gt 0 ] || { echo missing; return; }
  printf '%s\n' "$@" | sort -g | awk -v format="$format" -v runs="$runs" '{ value[NR] = $1 } END {
    printf "min " format " median " format " max " format, value[1],
      (value[int((NR + 1) / 2)] + value[int(NR / 2) + 1]) / 2, value[NR]
    if (NR < runs) printf " (%d runs)", NR
    printf "\n" }'
}

runs=$#
printf '%-21s build %-3s issue rate %s, collect median %s, collect 99th percentile %s, %d of %d pass, %d known failing%s\n' \
  "$kernel" "$build" "$(spread %.4f "${rates[@]}")" "$(spread %g "${medians[@]}")" \
  "$(spread %g "${tails[@]}")" "$passed" "$runs" "$known" "${failing[*]:+, failing: ${failing[*]}}"
[ "${#failing[@]}" -eq 0 ]
