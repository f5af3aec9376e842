#!/usr/bin/env bash
# usage: test_summary.sh TEST...
set -uo pipefail

known_list=dv/tests/known_failing.list
passed=0
failed=0
known=0
fixed=0
known_lines=()

reason_of() {
  [ -f "$known_list" ] && awk -v name="$1" '$1 == name { $1 = ""; sub(/^ +/, ""); print "known: " $0; found = 1 } END { exit !found }' "$known_list"
}

for name in "$@"; do
  result=$(cat "build/test/$name.result" 2>/dev/null || echo not-run)
  if reason=$(reason_of "$name"); then
    if [ "$result" = pass ]; then
      passed=$((passed + 1))
      fixed=$((fixed + 1))
      result="pass, listed as known failing"
    else
      known=$((known + 1))
    fi
    known_lines+=("$(printf '%-32s %-12s %s' "$name" "$result" "$reason")")
    continue
  fi
  if [ "$result" = pass ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  printf '%-32s %s\n' "$name" "$result"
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
