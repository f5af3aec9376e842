#!/usr/bin/env bash
# usage: stamp.sh BUILD SIZE [STAMP]
# prints the stamp of a flow run of BUILD at SIZE (full or layout) on the current tree, or,
# given the STAMP of an earlier run, fails unless that run read the same files and parameters
set -euo pipefail

build=$1
size=$2
# the flow's own inputs, so that a change to the gate-level testbench or to the other
# block keeps a layout usable
file_list=rtl/$([ "$build" = lsu ] && echo gzws_lsu.f || echo gzws.f)
mapfile -t sources < <(grep -v '^+' "$file_list")
inputs=("$file_list" "${sources[@]}" rtl/*.svh rtl/gzws_params.mk syn/config.mk syn/constraint.sdc
  syn/gzws_ram_1rw.sv)

commit=$(git rev-parse HEAD)
modified=$(git status --porcelain -- "${inputs[@]}" | cut -c4- | paste -sd ' ' -)
digest=$(find "${inputs[@]}" -type f -print0 | LC_ALL=C sort -z | xargs -0 sha256sum | sha256sum)
parameters=$(make -s --no-print-directory -f syn/config.mk GZWS_BUILD="$build" GZWS_SIZE="$size" \
  --eval 'parameters: ; @echo $(VERILOG_TOP_PARAMS)' parameters)
current="digest ${digest%% *}
parameters ${parameters:-none}"

if [ "$#" -lt 3 ]; then
  echo "commit $commit"
  echo "modified ${modified:-none}"
  echo "$current"
  exit 0
fi

stamp=$3
[ -f "$stamp" ] || { echo "stamp: missing $stamp"; exit 1; }
if [ "$(grep -E '^(digest|parameters) ' "$stamp")" != "$current" ]; then
  echo "stamp: $stamp is of other rtl or syn files or other parameters than the current tree"
  exit 1
fi
grep -E '^(commit|modified) ' "$stamp"
