# Guereza-WS

Guereza-WS is the issue stage of a SIMT cluster, written in SystemVerilog. It
holds up to 16 resident warps of 64 threads, packs the active threads of each
instruction into sub-warps for a 16-lane datapath, gathers three source
operands per lane from a banked single-port register file through operand
collectors, and dispatches to external ALU, MUL, SFU and LSU units. The units
return writebacks and per-thread branch outcomes, and a reconvergence stack per
warp handles divergence, thread exit and workgroup barriers.

```
 fetch model                                               unit models
     | decoded instr                                   ^ dispatch x4 (valid/ready)
     v                                                 |
  [ibuf]--heads-->[scheduler]-->[former]-->[collectors + bank arbiter]-->[dispatch]
     ^  credits      ^    ^                       ^    |
     |               |    |                       |    v
  commands     [scoreboard] [reconv]<--taken--[writeback]<-- writebacks x4 (valid/ready)
     |               ^      stack RAM              |
  [launch]-----------+------ register beats ------>+ [register file: 16 lanes x 4 banks, 1RW]
```

## Features

- Two shipped builds from one source: build R (row packing, 4 collectors, one
  round-robin over all warps) and build C (column packing with per-lane bank
  arbitration, 8 collectors, fetch groups of 4 warps).
- Scheduler with registered eligibility, live unit credits and former-queue
  space, and a credit reservation that keeps a full warp from starving behind
  one-row warps.
- Scoreboard with pending-write counts per register (a large-warp write
  completes with its last sub-warp), RAW, WAW and WAR blocking, and drain
  tracking per warp.
- Reconvergence stack of 16 entries per warp (top in flops, the rest in one
  single-port RAM), uniform branches without a push, exit, barriers that count
  exited warps, and a stack-overflow trap.
- Register banks mapped by warp, row and register, writes before reads with a
  read-wait bound of three cycles, and collectors that are refilled in the
  cycle they dispatch.
- Launch port with slot reservation per workgroup, APB3 registers with trap and
  error records, counters and an interrupt, and a C register header
  (`include/gzws_regs.h`).

The interface, the instruction set used by the testbench and the stack rules
are specified in `doc/interface.rst`. The microarchitecture is described in
`doc/design.rst`, the registers in `doc/registers.rst`, the testbench in
`doc/verification.rst` and the design review in `doc/design_review.rst`.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, one module per file, and the file lists `gzws_r.f` and `gzws_c.f` |
| `dv/checkers/` | bound assertion checkers, one per unit |
| `dv/units/` | unit testbenches of the scoreboard, the reconvergence unit and the operand path |
| `dv/tb/`, `dv/model/` | top-level testbench and the transaction-level reference model |
| `dv/tests/` | kernels (`cases/`), OpenSSL-generated SM3 fixtures (`fixtures/`) and test lists |
| `dv/mutants/` | the mutant table (deliberate test bugs) and its scripts' description |
| `syn/` | OpenROAD flow configuration, constraints and the RAM macro wrapper |
| `include/` | C register header |

## Running

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys,
Icarus Verilog and the OpenROAD flow scripts with the ASAP7 platform, all
expected on PATH. The test command is

```
make lint test elab
```

`make lint` runs Verilator -Wall and slang on both builds, `make test` builds
and runs the unit testbenches and every test in `dv/tests/tests.list` and
`dv/tests/kernels.list` and ends with a line `N passed, N failed`, and
`make elab` reads both builds into Yosys and fails on any latch, combinational
loop, undriven wire or multiply driven net. `make formal` runs the SymbiYosys
checks, `make coverage` reruns the build R suite with line and branch coverage,
`make mutants` runs the mutant table, and `make synth` and `make pnr` run the
flow (outside CI). CI runs `.ci/run`, which calls the test command and then
`make formal coverage mutants`, in about 45 minutes on 8 cores.

## Measured results

| Figure | Target | Build R | Build C | Measured by |
|---|---|---|---|---|
| issue rate, dependency-free two-source ALU stream, full masks | 0.9 sub-warps per cycle | 0.982 | 0.983 | `make test` (`perf_issue_full`) |
| issue rate, same stream, one-row masks | 0.9 sub-warps per cycle | 0.911 | 0.904 | `make test` (`perf_issue_row`) |
| issue-slot use, 16 warps, one load per eight ALU ops, load latency 100 to 300 | 70 % | 96.2 % | 94.9 % | `make test` (`perf_slot_use`) |
| collect latency median, writebacks on half of the cycles | 2 cycles or less | 3 | not measured | `make test` (`operand` testbench) |
| collect latency 99th percentile, same stream | 6 cycles or less | 5 | not measured | `make test` (`operand` testbench) |
| sub-warp rate of the operand path alone, 4 collectors | 0.9 | 0.950 | not measured | `make test` (`operand` testbench) |
| line coverage of the RTL, after 7 listed exclusions | 90 % | 100 % | not measured | `make coverage` |
| branch coverage of the RTL, after the same exclusions | 90 % | 100 % | not measured | `make coverage` |
| test-plan cover points hit | all | 20 of 20 | not measured | `make coverage` |
| mutants killed or resolved | all 30 | 27 killed, 1 proved equivalent, 2 waived | | `make mutants` |

Verilator counts statements and branch arms in procedural code only, so the
continuous assignments (about 190) are not measured by the coverage figures.
The exclusions and their reasons are in `dv/coverage/exclusions`, and the
waived mutants with their reasons in `dv/mutants/waived.tsv`.

`make test` runs every test on build R and the entries marked `c` in the test
lists (including the three performance kernels) on build C.

`make formal` runs the SymbiYosys proofs at 8-thread warps on 4 lanes. Every
property passes as a bounded check: each active thread is emitted exactly once
in exactly *k* sub-warps for variants R and C (13 cycles), and no pick or issue
sees a pending write on a source or destination (9 cycles). The same
properties run as bound assertions in every top-level test.

## Known issues

- The collect-latency median is 3 cycles against a target of 2. About a
  quarter of random two-source sub-warps put both sources in one bank, and a
  write or an older read on either bank adds a cycle, so more than half of the
  sub-warps take three cycles under the specified arbitration order.
- The formal checks are bounded, not unbounded proofs (abc pdr did not
  converge). At the depth reached, no dependent instruction pair reaches a
  collector, so the allocation-time hazard property is not yet exercised by the
  proof. The second-release proofs (each lane's own row returned, bound on
  waiting for a ready warp, reconverged mask) are not written.
- The parameter sweep (including the ROWS = 1, ROWS = 16 and two-bank builds)
  is not run, and coverage is measured on build R only.
- The `sfu_starvation` kernel completes but never runs the SFU short of
  credits, so it does not build the starvation case it was written for. The
  credit reservation is reached by `credit_exhaust` and the performance and
  random kernels instead.
- Synthesis of the full design (`make synth`) was started and stopped in
  technology mapping before it finished, and layout (`make pnr`) has not been
  run, so the 400 MHz target is not shown yet. The gate-level check of the
  synthesized netlist has not been run either.
- Variant C accepts a writeback record only when every lane wins its bank in
  the same cycle. Packed sub-warps with scattered rows can then throttle
  writeback, and a launch register write can wait over a thousand cycles
  behind steady writeback traffic. Per-lane write queues are planned and not
  built.
- The writeback path from the record skid through bank selection to the RAM
  write enables is long and has not been timed.
- A duplicated writeback record for a warp that still has other sub-warps
  outstanding is not detected.
