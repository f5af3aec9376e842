# sourced by the summary, coverage and mutant scripts, the formal recipe and CI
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

# Prints the processor time in whole seconds, user and system, of the children line of the
# output of times that ends file $1, and fails on any other last line. times must run in the
# shell whose children are counted, not in a command substitution, whose subshell has no
# children of its own.
children_seconds() {
  tail -n 1 "$1" 2> /dev/null | awk 'NF == 2 && $1 ~ /^[0-9]+m[0-9.]+s$/ && $2 ~ /^[0-9]+m[0-9.]+s$/ {
      for (i = 1; i <= 2; i++) { split($i, part, "m"); total += part[1] * 60 + part[2] }
      printf "%d\n", total
      found = 1
    }
    END { exit !found }'
}
