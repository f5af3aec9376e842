#!/usr/bin/env bash
# usage: sim_build.sh unit NAME BUILD | top BUILD
# SIM_PARAMS holds the parameters (NAME=VALUE ...) that the build gives the testbench top in
# place of its defaults, which are build R's. SIM_FILE_LIST names the design's file list of a
# top-level testbench in place of rtl/gzws.f, such as the load-store unit's for its own
# testbench, and SIM_EXTRA_LIST a second list, such as that one for the cluster testbench.
set -uo pipefail
. "$(dirname "$0")/slang_params.sh"

kind=$1
name=$2
build=${3:-$2}
file_list=${SIM_FILE_LIST:-rtl/gzws.f}
if [ "$kind" = unit ]; then
  out=build/sim/unit-$name
  [ "$build" = r ] || out=${out}_$build
  top=tb_gzws_$name
  tb_files=(dv/units/"$name"/*.sv)
  design=(rtl/gzws_pkg.sv -y rtl --libext .sv)
else
  # SIM_TOP names another testbench of dv/tb, built in build/sim/top-SIM_NAME, and SIM_NAME
  # alone a test build of tb_gzws_top, built in build/sim/top-BUILD-SIM_NAME
  top=${SIM_TOP:-tb_gzws_top}
  out=build/sim/top-$build
  if [ "$top" != tb_gzws_top ]; then
    out=build/sim/top-${SIM_NAME:-$top}
  elif [ -n "${SIM_NAME:-}" ]; then
    out=$out-$SIM_NAME
  fi
  tb_files=(dv/model/*.sv dv/tb/*.sv)
  design=()
fi

read -ra params <<< "${SIM_PARAMS:-}"
verilator_params=("${params[@]/#/-G}")
mapfile -t slang_params < <(slang_params "${params[@]}")
mkdir -p "$out"
log=$out/build.log

fail() {
  echo "$1" > "$log"
  echo failed > "$out/built"
  exit 0
}

[ -f "$file_list" ] || fail "missing $file_list"
extra_list=${SIM_EXTRA_LIST:-}
[ -z "$extra_list" ] || [ -f "$extra_list" ] || fail "missing $extra_list"
tb_path=dv/units/$name/$top.sv
[ "$kind" = top ] && tb_path=dv/tb/$top.sv
[ -f "$tb_path" ] || fail "missing testbench $tb_path"
echo "${params[*]}" > "$out/params"

# slang sorts the sources so that every package comes before its users
slang -q "${slang_params[@]}" "${design[@]}" "${tb_files[@]}" --top "$top" \
  --Mall "$out/sources.txt" --depfile-sort --depfile-trim > "$out/order.log" 2>&1
mapfile -t sources < <(grep -v '^rtl/' "$out/sources.txt" 2> /dev/null)
[ "${#sources[@]}" -gt 0 ] || sources=("${tb_files[@]}")

# checkers of the units in the build
if [ "$kind" = unit ]; then
  mapfile -t units < <(grep '^rtl/.*\.sv$' "$out/sources.txt" 2> /dev/null | grep -v '/gzws_pkg.sv$')
  rtl=(rtl/gzws_pkg.sv "${units[@]}" -y rtl +libext+.sv)
else
  mapfile -t units < <(grep -h '^rtl/.*\.sv$' "$file_list" ${extra_list:+"$extra_list"} | awk '!seen[$0]++')
  rtl=(-f "$file_list")
  # the lists share the package and the common units, which must be read once
  if [ -n "$extra_list" ]; then
    awk '!seen[$0]++' "$file_list" "$extra_list" > "$out/files.f"
    rtl=(-f "$out/files.f")
  fi
fi
checkers=(dv/checkers/gzws_run_end_pkg.sv)
for unit in "${units[@]}"; do
  for checker in dv/checkers/"$(basename "$unit" .sv)"_checker.sv \
    dv/checkers/"$(basename "$unit" .sv)"_*_checker.sv; do
    [ -f "$checker" ] && checkers+=("$checker")
  done
done
# gzws_lsu_*_checker.sv also matches the checkers of the units of the load-store unit
mapfile -t checkers < <(printf '%s\n' "${checkers[@]}" | awk '!seen[$0]++')

# Compiled objects are cached by ccache when it is installed. The output is kept in one
# file per module part, because a mutant then changes only a few files and the rest are
# taken from the cache. In depend mode ccache takes the include files from the compiler's
# dependency output, so a miss does not also run the preprocessor.
object_cache=
if command -v ccache > /dev/null; then
  object_cache=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
  export CCACHE_DEPEND=1
fi

# SIM_COVERAGE=0 leaves the coverage points out, for a binary whose runs no merge reads
coverage=(--coverage-line --coverage-user)
[ "${SIM_COVERAGE:-1}" = 0 ] && coverage=()

# Procedural loops are kept as loops. Unrolled, they make three times as much C++ for the
# top-level testbench and ten times as much for the operand testbench, which every build
# and mutant compiles, while the unrolled runs are up to a sixth faster at the top level.
opt_fast=${SIM_OPT:--O1}
jobs=${SIM_JOBS:-$(nproc)}
if ! verilator --cc --exe --main --timing --assert -Wall -Wno-fatal -Werror-USERFATAL rtl/gzws_lint.vlt \
  --x-assign unique --x-initial unique --unroll-count 1 --output-groups 0 \
  --top-module "$top" --Mdir "$out" -o sim "${coverage[@]}" \
  "${verilator_params[@]}" "${rtl[@]}" "${checkers[@]}" "${sources[@]}" > "$log" 2>&1; then
  echo failed > "$out/built"
  exit 0
fi

# The initial block of the top-level testbench runs the test sequence as one coroutine, on
# which gcc takes minutes and gigabytes at -O1. It runs once, so the file that holds it is
# compiled without optimization like the constructors. The unit testbenches drive their
# traffic from their initial blocks, so they are optimized throughout.
# gcc rejects a precompiled header made at another optimization level, so that file reads
# the header of the constructors, which is made at -O0.
: > "$out/cold.mk"
if [ "$kind" = top ]; then
  awk '/^VlCoroutine .*\) \{$/ { start = FNR } /^}/ && start { if (FNR - start > 5000) print FILENAME; start = 0 }' \
    "$out"/*.cpp | sort -u | sed 's|^.*/\(.*\)\.cpp$|\1.o|' | while read -r object; do
    echo "$object: override OPT_FAST = -O0"
    echo "$object: override VK_PCH_I_FAST = \$(VK_PCH_I_SLOW)"
    echo "$object: \$(VK_PCH_H).slow.gch"
  done > "$out/cold.mk"
fi

if make -C "$out" -j "$jobs" -f "V$top.mk" -f cold.mk OBJCACHE="$object_cache" \
  OPT_FAST="$opt_fast" OPT_SLOW=-O0 OPT_GLOBAL="$opt_fast" sim >> "$log" 2>&1; then
  echo ok > "$out/built"
else
  echo failed > "$out/built"
fi

# processor time of the build, Verilator and compiler included
times >> "$log"
