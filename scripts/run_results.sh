# sourced by the summary and coverage scripts
known_list=dv/tests/known_failing.list
passed=0
failed=0
known=0
fixed=0

# Sets result, listed, reason and note of run KEY and counts it. A run named in the
# known-failure list counts as known when it fails, and as passed and fixed when it passes.
# The note is empty for a pass that is not listed.
count_run() {
  result=$(cat "build/test/$1.result" 2> /dev/null || echo not-run)
  listed=
  if reason=$(awk -v key="$1" '$1 == key { $1 = ""; sub(/^ +/, ""); print; found = 1 } END { exit !found }' \
    "$known_list" 2> /dev/null); then
    listed=yes
  fi
  if [ "$result" = pass ]; then
    passed=$((passed + 1))
    note=
    [ -n "$listed" ] && fixed=$((fixed + 1)) && note="pass, listed as known failing: $reason"
  elif [ -n "$listed" ]; then
    known=$((known + 1))
    note="$result, known: $reason"
  else
    failed=$((failed + 1))
    note=$result
  fi
  return 0
}
