#!/usr/bin/env bash
# usage: test_summary.sh TEST...
set -uo pipefail
. "$(dirname "$0")/run_results.sh"

known_lines=()
for name in "$@"; do
  count_run "$name"
  if [ -z "$listed" ]; then
    printf '%-32s %s\n' "$name" "$result"
  else
    known_lines+=("$(printf '%-32s %s' "$name" "$note")")
  fi
done

if [ "${#known_lines[@]}" -gt 0 ]; then
  echo
  echo "listed in $known_list:"
  printf '%s\n' "${known_lines[@]}"
fi
echo
echo "$known known failures"
if [ "$fixed" -gt 0 ]; then
  echo "$fixed tests listed as known failing now pass"
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
