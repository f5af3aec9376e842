#!/usr/bin/env bash
# usage: test_summary.sh TEST...
set -uo pipefail
. "$(dirname "$0")/run_results.sh"

known_lines=()
for name in "$@"; do
  count_run "$name"
  if [ -z "$listed" ] || [ "$counted" = failed ]; then
    printf '%-32s %s\n' "$name" "${note:-$result}"
  else
    known_lines+=("$(printf '%-32s %s' "$name" "$note")")
  fi
done

if [ "${#known_lines[@]}" -gt 0 ]; then
  echo
  echo "listed in $known_list:"
  printf '%s\n' "${known_lines[@]}"
fi
malformed=$(known_list_errors)
if [ -n "$malformed" ]; then
  echo
  echo "entries of $known_list without a key, check names and a reason:"
  echo "$malformed"
  failed=$((failed + 1))
fi
echo
echo "$known known failures"
if [ "$fixed" -gt 0 ]; then
  echo "$fixed tests listed as known failing now pass"
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
