#!/usr/bin/env bash
# usage: run_test.sh KEY NAME SIM_DIR SEED
# SIM_COVERAGE=1 logs into build/coverage/test and writes build/coverage/data/KEY.dat
set -uo pipefail

key=$1
name=$2
sim_dir=$3
seed=$4
test_dir=build/test
coverage=()
if [ "${SIM_COVERAGE:-0}" = 1 ]; then
  test_dir=build/coverage/test
  mkdir -p build/coverage/data
  rm -f "build/coverage/data/$key.dat"
  coverage=(+verilator+coverage+file+build/coverage/data/"$key".dat)
fi
log=$test_dir/$key.log
result=$test_dir/$key.result
mkdir -p "$test_dir"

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
  +verilator+rand+reset+2 +verilator+seed+"$seed" "${coverage[@]}" \
  "${test_args[@]}" +seed="$seed" > "$log" 2>&1 < /dev/null
status=$?

if [ "$status" -eq 124 ]; then
  echo timeout > "$result"
elif [ "$status" -eq 0 ] && grep -Eq '(^|[^0-9])0 failed|PASS' "$log"; then
  echo pass > "$result"
else
  echo fail > "$result"
fi
