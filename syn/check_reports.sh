#!/usr/bin/env bash
# usage: check_reports.sh synth|pnr LOG_DIR REPORT_DIR
# fails on a missing report or line, and on negative setup slack; after layout also on
# negative hold slack, a router DRC violation or an unrouted net
set -uo pipefail

stage=$1
log_dir=$2
report_dir=$3
status=0

fail() {
  echo "$stage check: $1"
  status=1
}

need() {
  [ -f "$1" ] || { echo "$stage check: missing $1"; exit 1; }
}

slack_check() {
  local delay=$1 corner slack
  for corner in ${CORNERS:-WC BC}; do
    slack=$(sed -n "s/^worst $delay slack $corner \(-\?[0-9.]*\)$/\1/p" "$report")
    if [ -z "$slack" ]; then
      fail "no $delay slack for corner $corner in $report"
    elif [[ $slack == -* ]]; then
      fail "negative $delay slack $slack ps at corner $corner"
    fi
  done
}

if [ "$stage" = synth ]; then
  report=$log_dir/1_3_timing.log
  need "$report"
  need "$report_dir/synth_stat.txt"
  slack_check max
else
  report=$log_dir/6_3_pnr_report.log
  route_log=$log_dir/5_2_route.log
  drc_report=$report_dir/5_route_drc.rpt
  need "$report"
  need "$route_log"
  need "$drc_report"
  slack_check max
  slack_check min

  # router violations, from the last iteration in the log and from the report
  violations=$(grep -E 'Number of violations = [0-9]+' "$route_log" | tail -1 |
    sed 's/.*= \([0-9]*\).*/\1/')
  [ -n "$violations" ] || fail "no violation count in $route_log"
  [ "${violations:-1}" = 0 ] || fail "$violations router DRC violations"
  drc_entries=$(grep -c 'violation type' "$drc_report")
  [ "$drc_entries" = 0 ] || fail "$drc_entries entries in $drc_report"
  echo "router DRC violations $violations"

  unrouted=$(sed -n 's/^unrouted nets \([0-9]*\)$/\1/p' "$report")
  [ -n "$unrouted" ] || fail "no unrouted-net count in $report"
  [ "${unrouted:-1}" = 0 ] || fail "$unrouted unrouted nets"
fi

for item in cells macros 'design area'; do
  grep -q "^$item [0-9]" "$report" || fail "no $item line in $report"
done
grep -E '^(worst|routed|unrouted|cells|macros|design area)' "$report"
[ "$status" = 0 ] && echo "$stage check passed"
exit "$status"
