#!/usr/bin/env bash
# usage: run_test.sh KEY NAME SIM_DIR SEED
set -uo pipefail

key=$1
name=$2
sim_dir=$3
seed=$4
log=build/test/$key.log
result=build/test/$key.result
missed=build/test/$key.missed
coverage=build/test/$key.dat
mkdir -p build/test
rm -f "$coverage" "$missed"

# a binary that did not build fails its test
if [ "$(cat "$sim_dir/built" 2>/dev/null)" != ok ]; then
  {
    echo "build failed, log follows"
    cat "$sim_dir/build.log" 2>/dev/null
  } > "$log"
  echo build-error > "$result"
  exit 0
fi

# a kernel runs under the testbench's kernel test
if [[ $name == kernel/* ]]; then
  test_args=(+test=kernel +kernel=dv/tests/cases/"${name#kernel/}".s)
else
  test_args=(+test="$name")
fi

timeout "${TEST_TIMEOUT:-900}" "$sim_dir/sim" \
  +verilator+rand+reset+2 +verilator+seed+"$seed" +verilator+coverage+file+"$coverage" \
  "${test_args[@]}" +seed="$seed" > "$log" 2>&1 < /dev/null
status=$?

if [ "$status" -eq 124 ]; then
  echo timeout > "$result"
elif [ "$status" -eq 0 ] && grep -Eq '(^|[^0-9])0 failed|PASS' "$log" && ! grep -q '^MISSED ' "$log"; then
  echo pass > "$result"
else
  echo fail > "$result"
fi

# The testbench prints the names of the checks that a run missed on one RUN MISSED line, and
# only when nothing else failed. A run stopped by an assertion or a crash never gets there.
if [ "$status" -eq 1 ] && [ "$(grep -c '^RUN MISSED ' "$log")" -eq 1 ] &&
  ! grep -Eq 'ERROR (cycle|at the end)|FAIL[: ]' "$log"; then
  sed -n 's/^RUN MISSED //p' "$log" > "$missed"
fi
