# sourced by the summary, coverage and mutant scripts, the formal and perf-groups recipes and CI
known_list=dv/tests/known_failing.list
passed=0
failed=0
known=0
fixed=0

# An entry of the known-failure list is a key, the names of the checks that the run may miss
# (comma separated, the keys of the FIGURE lines that print them, or the tasks of a proof file)
# and a reason. Prints every line that does not have that form.
known_list_errors() {
  awk '!/^[[:space:]]*(#|$)/ && !($2 ~ /^[a-z0-9_]+(,[a-z0-9_]+)*$/ && NF >= 3) { print }' \
    "$known_list" 2> /dev/null
}

# Sets result, missed, listed, checks, reason, counted (passed, known or failed) and note of
# run KEY, whose files are BASE.result and BASE.missed (build/test/KEY by default), and counts
# it. A listed run counts as known only when it failed by missing named checks alone and the
# entry names every one of them. A listed run that passes counts as passed and fixed. The note
# is empty for a pass that is not listed.
count_run() {
  local base=${2:-build/test/$1} entry name
  result=$(cat "$base.result" 2> /dev/null || echo not-run)
  missed=
  [ "$result" = fail ] && missed=$(cat "$base.missed" 2> /dev/null)
  listed=
  checks=
  reason=
  if entry=$(awk -v key="$1" '$1 == key { $1 = ""; sub(/^ +/, ""); print; found = 1 } END { exit !found }' \
    "$known_list" 2> /dev/null); then
    listed=yes
    checks=${entry%% *}
    reason=${entry#* }
  fi
  counted=failed
  if [ "$result" = pass ]; then
    counted=passed
  elif [ -n "$listed" ] && [ -n "$missed" ] && echo "$checks" | grep -Eqx '[a-z0-9_]+(,[a-z0-9_]+)*'; then
    counted=known
    for name in $missed; do
      case ,$checks, in
        *,$name,*) ;;
        *) counted=failed ;;
      esac
    done
  fi
  case $counted in
    passed)
      passed=$((passed + 1))
      note=
      [ -n "$listed" ] && fixed=$((fixed + 1)) && note="pass, listed as known failing: $reason"
      ;;
    known)
      known=$((known + 1))
      note="$result, missed $missed, known: $reason"
      ;;
    failed)
      failed=$((failed + 1))
      note=$result
      [ -n "$missed" ] && note="$note, missed $missed"
      [ -n "$listed" ] && note="$note, not excused by the known-failure list, which allows $checks"
      ;;
  esac
  return 0
}

# Prints the tasks of a SymbiYosys log $1 that ended in FAIL, the file's name $3 standing for
# a file without tasks, whose work folder is $2. Fails when a task ended otherwise than in PASS
# or FAIL, or when none failed.
formal_missed() {
  awk -v folder="$2" -v file="$3" '/\] DONE \(/ {
      match($0, /\[[^]]*\]/)
      task = substr($0, RSTART + 1, RLENGTH - 2)
      task = task == folder ? file : substr(task, length(folder) + 2)
      status = $0
      sub(/.*DONE \(/, "", status)
      sub(/,.*/, "", status)
      if (status == "FAIL") tasks = tasks " " task
      else if (status != "PASS") other = 1
    }
    END { if (other || tasks == "") exit 1; print substr(tasks, 2) }' "$1"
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
