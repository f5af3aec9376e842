#!/usr/bin/env bash
# usage: sweep.sh [LIST]
# SWEEP_POINTS and SWEEP_TESTS limit the run to the named points and tests, SIM_JOBS sets the
# parallel builds and runs
set -uo pipefail
. "$(dirname "$0")/run_results.sh"
. "$(dirname "$0")/slang_params.sh"

list=${1:-dv/tests/sweep.list}
jobs=${SIM_JOBS:-2}
start=$(date +%s)

[ -f "$list" ] || { echo "missing $list"; exit 1; }

# the sizes of a point, in the order of the list's header, and its variant as parameters
point_params() {
  local variant=$1
  local sizes=("${@:2}")
  local names=(NUM_WARPS WARP_WIDTH NUM_LANES NUM_BANKS NUM_COLLECTORS NUM_REGS STACK_DEPTH GROUP_SIZE)
  local index
  for index in "${!names[@]}"; do
    printf '%s=%s ' "${names[$index]}" "${sizes[$index]}"
  done
  printf 'VARIANT=%s' "$([ "$variant" = c ] && echo 1 || echo 0)"
}

# test sets first, then points
declare -A sets
points=()
while read -r first rest; do
  case $first in
    '' | '#'*) ;;
    set) sets[${rest%% *}]=${rest#* } ;;
    *) points+=("$first $rest") ;;
  esac
done < "$list"

builds=()
runs=()
declare -A point_keys=()
for point in "${points[@]}"; do
  read -ra fields <<< "$point"
  name=${fields[0]}
  if [ -n "${SWEEP_POINTS:-}" ] && [[ " $SWEEP_POINTS " != *" $name "* ]]; then continue; fi
  if [ "${#fields[@]}" -lt 11 ]; then
    echo "sweep point $name: expected variants, eight sizes and tests"
    exit 1
  fi
  tests=()
  for item in "${fields[@]:10}"; do
    if [[ $item == @* ]]; then
      [ -n "${sets[${item#@}]:-}" ] || { echo "sweep point $name: no set ${item#@}"; exit 1; }
      read -ra members <<< "${sets[${item#@}]}"
      tests+=("${members[@]}")
    else
      tests+=("$item")
    fi
  done
  for variant in $(echo "${fields[1]}" | grep -o .); do
    [[ $variant == [rc] ]] || { echo "sweep point $name: variant $variant is not r or c"; exit 1; }
    params=$(point_params "$variant" "${fields[@]:2:8}")
    keys=""
    for test in "${tests[@]}"; do
      seed=${test#*:}
      [ "$seed" = "$test" ] && seed=1
      test=${test%%:*}
      if [ -n "${SWEEP_TESTS:-}" ] && [[ " $SWEEP_TESTS " != *" ${test#kernel/} "* ]]; then continue; fi
      key=sweep/$name-$variant/${test#kernel/}
      runs+=("$key,$test,build/sim/top-$variant-sweep-$name,$seed,$params")
      keys+=" $key"
      [ "$test" = lint ] || [[ " ${builds[*]} " == *"$variant|sweep-$name|"* ]] ||
        builds+=("$variant|sweep-$name|$params")
    done
    [ -n "$keys" ] && point_keys[$name-$variant]=$keys
  done
done
[ "${#point_keys[@]}" -gt 0 ] || { echo "no sweep point or test selected"; exit 1; }

# A build is kept when its parameters are the same and no compiled source is newer.
build_one() {
  IFS='|' read -r variant sim_name params <<< "$1"
  out=build/sim/top-$variant-$sim_name
  if [ "$(cat "$out/built" 2> /dev/null)" = ok ] && [ "$(cat "$out/params" 2> /dev/null)" = "$params" ] &&
    [ -z "$(find rtl dv/checkers dv/model dv/tb scripts/sim_build.sh -newer "$out/built" -type f)" ]; then
    echo "kept $out"
  else
    SIM_PARAMS="$params" SIM_NAME=$sim_name SIM_JOBS=1 scripts/sim_build.sh top "$variant"
    echo "built $out: $(cat "$out/built")"
  fi
}

# Lint runs Verilator -Wall and slang on the file list with the point's parameters, as make
# lint does, and needs no build.
run_one() {
  IFS=',' read -r key test sim_dir seed params <<< "$1"
  mkdir -p "build/test/$(dirname "$key")"
  if [ "$test" != lint ]; then
    scripts/run_test.sh "$key" "$test" "$sim_dir" "$seed"
    return
  fi
  read -ra items <<< "$params"
  verilator_params=("${items[@]/#/-G}")
  mapfile -t slang_params < <(slang_params "${items[@]}")
  if verilator --lint-only --quiet -Wall rtl/gzws_lint.vlt -f rtl/gzws.f --top-module gzws_top \
    "${verilator_params[@]}" > "build/test/$key.log" 2>&1 &&
    slang -q -f rtl/gzws.f --top gzws_top -Werror "${slang_params[@]}" >> "build/test/$key.log" 2>&1; then
    echo pass > "build/test/$key.result"
  else
    echo fail > "build/test/$key.result"
  fi
}
export -f build_one run_one slang_params

# every build first, then every run, each list on all jobs
[ "${#builds[@]}" -eq 0 ] || printf '%s\n' "${builds[@]}" | xargs -d '\n' -P "$jobs" -I{} bash -c 'build_one "$1"' _ {}
built=$(date +%s)
printf '%s\n' "${runs[@]}" | xargs -d '\n' -P "$jobs" -I{} bash -c 'run_one "$1"' _ {}

# one line per point and variant, then the total
status=0
passed_points=0
total_passed=0
total_failed=0
total_known=0
echo
for point in $(printf '%s\n' "${!point_keys[@]}" | sort); do
  passed=0
  failed=0
  known=0
  notes=""
  for key in ${point_keys[$point]}; do
    count_run "$key"
    [ -n "$note" ] || continue
    [ "$counted" = failed ] && note+=", see build/test/$key.log"
    notes+=" ${key##*/} $note;"
  done
  verdict=pass
  [ "$failed" -gt 0 ] && verdict=FAIL && status=1
  [ "$verdict" = pass ] && passed_points=$((passed_points + 1))
  total_passed=$((total_passed + passed))
  total_failed=$((total_failed + failed))
  total_known=$((total_known + known))
  printf '%-14s %-4s %2d passed, %d failed, %d known failing.%s\n' "$point" "$verdict" "$passed" "$failed" "$known" "${notes%;}"
  for key in ${point_keys[$point]}; do
    sed -n "s|^FIGURE \(issue_rate\)|  ${key##*/}: \1|p" "build/test/$key.log" 2> /dev/null
  done
done
end=$(date +%s)
echo
echo "$passed_points of ${#point_keys[@]} builds pass; $total_passed runs passed, $total_failed failed, $total_known known failing"
echo "builds $((built - start)) s, runs $((end - built)) s, on $jobs jobs"
exit $status
