#!/usr/bin/env bash
# usage: gate.sh NETLIST KERNEL SEED -GNAME=VALUE...
# runs one top-level kernel on the synthesized netlist in Verilator, then the reset check in Icarus
# the generated C++ is compiled with one job, because two parallel compiles of it can run out of memory
set -uo pipefail

netlist=$1
kernel=$2
seed=$3
shift 3
params=("$@")
out=build/gate
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
cell_models=("$cells"/asap7sc7p5t_*_RVT_*.v)
# verilator runs the library's flop tables as blocking updates, so a flop can take its upstream flop's new value
verilator_cell_models=(syn/gzws_gate_cells.v "$cells"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_*.v)
mkdir -p "$out"

[ -f "$netlist" ] || { echo "gate: missing netlist $netlist"; exit 1; }
[ -f "dv/tests/cases/$kernel.s" ] || { echo "gate: missing kernel $kernel"; exit 1; }

# The package gives the testbench its types and the netlist replaces every other rtl file. The
# parameters size the testbench as the netlist was synthesized. The synthesized gzws_top has
# no parameters left, so PINNOTFOUND is waived for the overrides that the testbench passes it.
echo "gate: verilator build of tb_gzws_top on $netlist"
if ! verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-PINNOTFOUND \
  --timescale 1ns/10ps --x-assign unique --x-initial unique --build-jobs 1 \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  --top-module tb_gzws_top --Mdir "$out/top" -o sim "${params[@]}" \
  rtl/gzws_pkg.sv "$netlist" "${verilator_cell_models[@]}" syn/fakeram7_256x32.sv \
  dv/checkers/gzws_run_end_pkg.sv \
  dv/model/gzws_ref_model.sv dv/tb/gzws_tb_pkg.sv dv/tb/tb_gzws_top.sv > "$out/top_build.log" 2>&1; then
  echo "gate: verilator build failed, see $out/top_build.log"
  exit 1
fi

echo "gate: kernel $kernel, seed $seed"
timeout "${TEST_TIMEOUT:-3600}" "$out/top/sim" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +test=kernel +kernel=dv/tests/cases/"$kernel".s +seed="$seed" > "$out/top.log" 2>&1 < /dev/null
status=$?
kernel_passed=1
if [ "$status" -ne 0 ] || ! grep -q '^PASS' "$out/top.log"; then
  echo "gate: kernel $kernel failed (exit $status), see $out/top.log"
  kernel_passed=0
fi
grep -E 'compared|^PASS|^FAIL' "$out/top.log"

echo "gate: icarus reset check from unknown state"
if ! iverilog -g2012 -o "$out/reset.vvp" syn/gzws_gate_reset_tb.v "$netlist" "${cell_models[@]}" \
  syn/fakeram7_256x32.sv > "$out/reset_build.log" 2>&1; then
  echo "gate: icarus build failed, see $out/reset_build.log"
  exit 1
fi
timeout 600 vvp -n "$out/reset.vvp" > "$out/reset.log" 2>&1
status=$?
cat "$out/reset.log"
[ "$status" -eq 0 ] && grep -q '^PASS' "$out/reset.log" && [ "$kernel_passed" = 1 ]
