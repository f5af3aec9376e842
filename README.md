# Guereza-WS

Guereza-WS is the issue stage of a SIMT cluster, written in SystemVerilog. It
holds up to 16 resident warps of 64 threads, packs the active threads of each
instruction into sub-warps for a 16-lane datapath, gathers three source
operands per lane from a banked single-port register file through operand
collectors, and dispatches to external ALU, MUL, SFU and LSU units. The units
return writebacks and per-thread branch outcomes, and a reconvergence stack per
warp handles divergence, thread exit and workgroup barriers. The block is
designed for 400 MHz on ASAP7.

```
 fetch model                                               unit models
     | decoded instr                                   ^ dispatch x4 (valid/ready)
     v                                                 |
  [ibuf]--heads-->[scheduler]-->[former]-->[collectors + bank arbiter]-->[dispatch]
     ^  credits      ^    ^                       ^    |   read data forwarded
     |               |    |                       |    v
  commands     [scoreboard] [reconv]<--taken--[writeback + write slots]<-- writebacks x4
     |               ^      stack RAM              |
  [launch]-----------+------ register beats ------>+ [register file: 16 lanes x 4 banks, 1RW]
```

## Features

- Two shipped builds from one source: build R (row packing, 4 collectors, one
  round-robin over all warps) and build C (column packing with per-lane bank
  arbitration, 8 collectors, fetch groups of 4 warps).
- Scheduler with registered eligibility, live unit credits and former-queue
  space, a credit reservation that keeps a full warp from starving behind
  one-row warps, and fetch groups picked in two round-robin levels. A warp
  that has waited `GROUP_WAIT_LIMIT` cycles outside the active group joins the
  first level without moving the group.
- Scoreboard with pending-write counts per register, so a large-warp write
  completes with its last sub-warp, and RAW, WAW and WAR blocking.
- Reconvergence stack of 16 entries per warp (top in flops, the rest in one
  single-port RAM), uniform branches without a push, exit, barriers that count
  exited warps, and a stack-overflow trap.
- Register banks mapped by warp, row and register, each serving a read that
  has waited three cycles, then a write, then the oldest read. Read data is
  forwarded to dispatch, so a sub-warp without conflicts is complete one cycle
  after it enters a collector.
- Fetch credits held while a branch, jump or exit of the warp is unresolved,
  so the fetch port is not spent on instructions that a redirect flushes.
- Writes held in slots per bank (per lane and bank in build C), records
  retired in order per port, and launch register beats written lane by lane.
- Launch port with slot reservation per workgroup, APB3 registers with trap and
  error records, counters and an interrupt, and a C register header
  (`include/gzws_regs.h`).

The interface, the instruction set used by the testbench and the stack rules
are specified in `doc/interface.rst`. The microarchitecture is described in
`doc/design.rst`, the registers in `doc/registers.rst`, the testbench, test
plan, proofs and mutants in `doc/verification.rst`, synthesis and layout in
`doc/physical.rst`, and the design review in `doc/design_review.rst`.

## Files

| Folder | Content |
|---|---|
| `rtl/` | RTL, one module per file, the headers of sized records (`gzws_types.svh`), of the bank sizes (`gzws_bank_sizes.svh`) and of the two bank mapping functions (`gzws_bank_of.svh`, `gzws_bank_address.svh`), the file list `gzws.f` and the parameters of the builds (`gzws_params.mk`) |
| `dv/checkers/` | bound assertion checkers and measurement probes |
| `dv/units/` | unit testbenches of the scoreboard, the reconvergence unit and the operand path |
| `dv/tb/`, `dv/model/` | top-level testbenches (one build, and a build R and a build C instance side by side) and the transaction-level reference model |
| `dv/elab/` | the two-instance netlist that `make elab` reads |
| `dv/tests/` | kernels (`cases/`), OpenSSL-generated SM3 fixtures (`fixtures/`) and test lists |
| `dv/formal/` | SymbiYosys harnesses and their `.sby` files, and the eqy file of `make equiv` |
| `dv/coverage/`, `dv/mutants/` | coverage exclusions, and the mutant table |
| `syn/` | OpenROAD flow configuration, constraints, the RAM macro wrapper and the report checks |
| `include/` | C register header |

## Running

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy,
Icarus Verilog and the OpenROAD flow scripts with the ASAP7 platform, all
expected on PATH, and ccache, which the simulation builds use when it is
installed. The test command, which CI runs, is

```
make lint test elab
```

Both builds compile the same file list, `rtl/gzws.f`. The parameters of
`gzws_top` select the build: their defaults are build R, and
`rtl/gzws_params.mk` gives those of build C and of the layout sizes, which the
Makefile and the flow configuration pass to each tool. `make lint` runs
Verilator -Wall and slang on both builds. `make test` builds
the unit testbenches and one top-level testbench per build that the test lists
name (the shipped builds and the unit testbenches with line and cover-point
coverage, the test builds of `dv/tests/builds.list` and the two-build testbench `dv/tb/tb_gzws_two_builds.sv` without), runs every entry of `dv/tests/tests.list` and `dv/tests/kernels.list`,
and ends with a line `N passed, N failed`. A test named in
`dv/tests/known_failing.list` is reported with its reason and is not counted
as failed. `make elab` reads both builds, and one netlist with an instance of each, into Yosys and fails on any latch,
combinational loop, undriven wire or multiply driven net. CI (`.ci/run`) also
runs `make formal`, `make coverage` and `make mutants`, and prints every stage
with its wall and processor time. `make coverage` fails when a figure is below its
target, when an exclusion no longer matches its line, when the data of a
run is missing, or when an RTL file or header with points has no row in its table. `make perf-seeds`, `make perf-groups` and
`make sweep` run outside CI, and so do `make synth`, `make pnr`, `make cells`
and `make gate`, which use the OpenROAD flow, and `make equiv`, which proves
with eqy that the whole top is equivalent to that of a reference commit
(`doc/verification.rst`). `make synth` synthesizes both
builds at full size. `make pnr` lays out the whole top of variant R
(`BUILD=c` for variant C) at the reduced sizes of `GZWS_PARAMS_layout` in `rtl/gzws_params.mk` (4 warps of 32
threads on 2 lanes, 2 banks per lane, 2 collectors, 16 registers and a stack
of 8), or its units
one by one with `PNR_UNITS=units`, as described in `doc/physical.rst`.

## Measured results

A figure is from the target named, on the current RTL unless a commit is
given. The `make test` figures come from one run of `.ci/run` at the seeds of
the test lists, and a kernel that misses a target it sets fails. The
"four collectors" column is build C with `NUM_COLLECTORS` = 4 (test build
`c4`).

| Figure | Target | Build R | Build C | Four collectors | Measured by | RTL |
|---|---|---|---|---|---|---|
| issue rate, dependency-free two-source ALU stream, full masks | 0.9 sub-warps per cycle | 1.000 | 0.999 | 0.999 | `make test` (`perf_issue_full`, `perf_seeds_full-c4`) | |
| issue rate, same stream, one-row masks | 0.9 | 0.965 | 0.957 | 0.965 | `make test` (`perf_issue_row`, `perf_seeds_row-c4`) | |
| issue rate, same stream, scattered masks (a quarter of the threads, one per lane in a random row) | 0.9 | 0.999 | 0.951 | 0.938 | `make test` (`perf_issue_scattered`, `perf_seeds_scattered-c4`) | |
| collect latency median, writing records on about half of the cycles | 2 cycles or less | 1 | 1 | | `make test` (`perf_collect_latency`) | |
| collect latency 99th percentile, same stream | 6 cycles or less | 4 | 4 | | `make test` (`perf_collect_latency`) | |
| collect latency median at full writeback load, full, one-row and scattered masks | 2 (the kernels' own check) | 2, 3, 1 | 2, 3, 4 | 2, 2, 3 | `make test` (`perf_seeds_*`, seed 32) | |
| collect latency 99th percentile at full writeback load, same masks | 6 cycles or less | 4, 5, 3 | 4, 5, 5 | | `make test` (`perf_issue_*`) | |
| collect latency median and 99th percentile in the operand-path testbench, writes on half of the cycles | 2 and 6 | 2 and 4 | 2 and 4 | | `make test` (`operand`, `operand_c`) | |
| sub-warp rate of the operand path alone | 0.9 | 0.995 | 1.000 | | `make test` (`operand`, `operand_c`) | |
| issue-slot use, 16 warps, one load per eight ALU ops, load latency 100 to 300 | 70 % | 96.6 % | 95.8 % | | `make test` (`perf_slot_use`) | |
| issue rate, collect-latency median and 99th percentile over seeds 32 to 41 | 0.9, and 2 and 6 | see the seed-set table below | | | `make perf-seeds` | 2b476a3 |
| issue rate at fetch-group sizes 1, 2, 4 and 16, full masks | 0.9 | | 0.999, 0.999, 0.999, 1.000 | | `make perf-groups` | 2b476a3 |
| the same, one-row masks | 0.9 | | 0.961, 0.958, 0.958, 0.958 | | `make perf-groups` | 2b476a3 |
| the same, scattered masks | 0.9 | | 0.951, 0.945, 0.947, 0.947 | | `make perf-groups` | 2b476a3 |
| issue rate at 8 warps, 4 banks and 4 collectors, full, one-row and scattered masks | 0.9 | 0.998, 0.948, 0.997 | 0.998, 0.948, 0.915 | | `make sweep` (`eight_warps`) | |
| collect latency median and 99th percentile at 8 warps, 4 banks and 4 collectors, writing records on about half of the cycles | 2 and 6 | 1 and 4 | 1 and 4 | | `make sweep` (`eight_warps`, `perf_collect_latency`) | |
| issue rate with two banks per lane, full and one-row masks, and the stream of `perf_collect_latency` | none (two single-port banks bound it at 0.67, and at 0.8 where half of the instructions write) | 0.656, 0.629 and 0.764 | 0.656, 0.629 and 0.764 | | `make sweep` (`two_banks`) | |
| longest wait of a warp from ready outside the active group to its pick | | | 70 cycles | | `make test` (`perf_issue_full-c`) | |
| longest wait of a ready warp for its pick, against the bound computed from the gaps measured in that wait | the bound | 782 against 45,197 cycles | 773 against 41,206 cycles | | `make test` (`credit_exhaust`) | |
| line coverage of the RTL, both builds merged, after 3 listed exclusions | 90 % | 100 % (435 of 435) | | | `make coverage` | |
| branch coverage of the RTL, both builds merged | 90 % | 100 % (485 of 485) | | | `make coverage` | |
| test-plan cover points hit, both builds merged | all | 29 of 29 | | | `make coverage` | |
| SymbiYosys proofs at 8-thread warps on 4 lanes, both variants | every task passes | passed | | | `make formal` | |
| mutants of the 49 rows, every row not gone killed or resolved | at most two waived | 40 killed, 2 proved equivalent by eqy (M026, M028), 1 waived (M046), 6 gone (M012, M022 to M025, M033) | | | `make mutants` | |
| full-size synthesis at 400 MHz, setup slack at the slow corner | not negative | met (+914.6 ps) | met (+820.7 ps) | | `make synth` (`doc/physical.rst`) | 2b476a3 (R), 4b32855 (C) |
| layout of the whole top at the layout sizes, 400 MHz, slow and fast corners | every net routed, no router DRC violation, no negative setup or hold slack | passed: 59,765 of 59,765 nets routed, 0 violations, setup and hold slack +500.0 and +5.3 ps (WC), +1531.8 and +26.1 ps (BC) | passed: 61,358 of 61,358 nets routed, 0 violations, setup and hold slack +496.7 and +24.5 ps (WC), +1514.2 and +31.2 ps (BC) | | `make pnr`, `make pnr BUILD=c` (`doc/physical.rst`) | 2b476a3 (R), b21c14f (C) |
| kernel `random_sixteen` on the final netlist of that layout, and every control output known after reset from X | passes | passed | passed | | `make gate`, `make gate BUILD=c` | 2b476a3 (R), b21c14f (C) |
| the same on the synthesized netlist of the layout sizes | passes | passed | passed | | `make gate GATE_STAGE=synth` (`BUILD=c` for build C) | |
| whole top equivalent to that of commit 2b476a3 at the layout sizes, RAM model as a black box | equivalent | equivalent | equivalent | | `make equiv` | 07b1be6 |
| CI wall and processor time in a clean clone, 8 cores | half an hour, 6,000 s of processor time | 1828 s and 5,320 s in all on commit b56add8, on a machine shared with other jobs: test 910 s (1933 s), then coverage 9 s (5 s) and mutants 909 s (2243 s), and beside them lint 180 s (20 s), elab 861 s (282 s) and formal 1770 s (837 s). Before the precompiled headers, 1229 s and 7,560 s (commit 37f61a0) (`doc/verification.rst`, CI) | | | `.ci/run` | |

The seed sets of `make perf-seeds` give the lowest, median and highest figure
of each stream over the seeds run, on the RTL of commit 2b476a3.

| Stream | Build | Seeds run | Issue rate | Collect-latency median | Collect-latency 99th percentile |
|---|---|---|---|---|---|
| full masks | R | 32 to 41 | 0.9991, 0.9994, 0.9996 | 2, 2, 2 | 4, 4, 4 |
| full masks | C | 32 to 41 | 0.9991, 0.9995, 0.9996 | 2, 2, 2 | 4, 4, 4 |
| full masks | C, four collectors | 32 to 41 | 0.9989, 0.9994, 0.9996 | 2, 2, 2 | 4, 4, 4 |
| one-row masks | R | 32 to 41 | 0.9595, 0.9641, 0.9785 | 2, 2, 3 | 5, 5, 5 |
| one-row masks | C | 32 to 41 | 0.9548, 0.9642, 0.9663 | 2, 2, 3 | 5, 5, 5 |
| one-row masks | C, four collectors | 32 to 41 | 0.9595, 0.9636, 0.9670 | 2, 2, 2 | 5, 5, 5 |
| scattered masks | R | 32 to 41 | 0.9980, 0.9983, 0.9985 | 1, 1, 1 | 3, 3, 3 |
| scattered masks | C | 32 to 41 | 0.9407, 0.9473, 0.9554 | 4, 4, 4 | 5, 5, 5 |
| scattered masks | C, four collectors | 32 to 41 | 0.9350, 0.9402, 0.9430 | 3, 3, 3 | 5, 5, 5 |

The collect-latency median of 2 is the specification's target at half
writeback load. The `perf_seeds_*` kernels check it at full load as well, and
the runs that miss that stricter check are known failures. Every formal
property, its depth and its covers are listed in `doc/verification.rst`.

## Release status

Release 1.0 is variant R (build R), on the RTL of commit 2b476a3, whose
whole-top layout at the layout sizes passed `make pnr` and whose final netlist
passed `make gate`. Its figures are those of the table above, and its known
issues those listed below. Since commit 2b476a3 the RTL has changed only in
form: the sizes and the variant moved from package constants to module
parameters of every unit and of `gzws_top`, and the top checks them at
elaboration. Yosys equivalence checks of the scheduler (builds R and C) and
of the writeback unit (build R), a comparison of the flattened netlists of the
top after the operand block's conversion, and the top-level runs compared
before and after each conversion found no change in the logic. The size and variant defines were removed
after that. Every result and figure line of `make test` was the same before
and after their removal, and so was the synthesized netlist of build R at the
layout sizes, byte for byte. The removal also corrected the length of the
operand read list in the top of an instance whose collector count differed
from the package's. That affected the build C instance of the two-build
netlist and testbench, and build C at the layout sizes, whose synthesized
netlist is the same as before only with the old length restored.
The bank sizes then moved into `rtl/gzws_bank_sizes.svh` and the bank
mapping header was split in two. For both builds, the whole top read into
Yosys with `read_slang` and processed with `proc` and `opt_clean` before and
after that change had the same cell counts by type and width, the same
memories and the same public wires, and `make test` passed. `make equiv`
proved the whole top of commits b21c14f and d43344b and of the current RTL
(commit 07b1be6) equivalent to that of commit 2b476a3 for builds R and C at
the layout sizes, with the RAM model as a black box (`doc/verification.rst`).

Release 2.0 adds variant C (build C), on the RTL of commit b21c14f, whose
whole-top layout at the layout sizes passed `make pnr BUILD=c` (61,358 of
61,358 nets routed, no router DRC violation, setup and hold slack +496.7 and
+24.5 ps at the slow corner and +1514.2 and +31.2 ps at the fast corner) and
whose final netlist passed `make gate BUILD=c` (`doc/physical.rst`). Its
figures are those of the table above, and its known issues those listed
below. Since commit b21c14f the RTL has changed in the bank-size headers and
in the removal of the size defines, as described above. `make equiv` proved
the whole top of build C at the layout sizes on commit b56add8 equivalent to
that of commit b21c14f, and a run of the same check by hand, with the
reference read as its layout flow read it, proved it equivalent to the
laid-out top as well (`doc/verification.rst`, Equivalence with the release
RTL).

## Known issues

- `make synth` of build R at full size has not been run since commit 2b476a3. The RTL has changed since in form only (`Release status`).
- `make equiv` has not been completed at full size. The runs of build R were stopped, the last when its memory passed 4 GB with 1932 of its 2246 partitions proved and none failed, and build C was not run (`doc/verification.rst`).
- Layout unit by unit has passed for `gzws_csr`, `gzws_launch` and `gzws_former` only (commit e7a3923), and the other seven units, among them the two with macros, have not been laid out alone.
- A clean `.ci/run` on 8 jobs took 1828 s of wall time on commit b56add8, slightly above the aim of half an hour, on a machine that also ran a synthesis and a parameter sweep at low priority. Its 5,320 s of processor time meets the target of 6,000 s, with 680 s to spare, so a later addition to CI can exceed it. Most of the wall time is the formal stage (1770 s beside the test and mutant stages).
- The collect-latency median at full writeback load is 3 on the one-row runs of both builds at seed 32 and at seeds 36 and 39 (build R) and 35 and 38 (build C), and 4 on the scattered runs of build C (3 at four collectors) at every seed, above the `perf_seeds_*` kernels' check of 2, because the higher one-row rate of the held fetch credits raised the bank traffic and a shorter read wait bound costs issue rate (`doc/verification.rst`, Issue-rate seed sets). These runs are known failures.
- `make sweep` ran to the end on commit b56add8: 16 of 16 builds, 359 runs passed, none failed, and 6 known failures, the three rate kernels at `two_banks` on both builds. There they miss the kernels' issue-rate check of 0.9, `perf_issue_row` also misses its 99th-percentile check (9 against 6) and `perf_collect_latency` its median check (4 against 2). The specification sets these limits for the shipped builds only. SM3 runs at the shipped builds only (`doc/verification.rst`, Parameter sweep).
- The scheduler's wait bound is 1315 cycles at the shipped sizes even with a credit returned and a queue entry freed in every cycle, so in the top-level tests the bound computed from the measured gaps is far above the longest waits, and kernels with tight limits of their own (`sched_group_fallback`, `sched_overdue_in_place`, `sched_overdue_sfu`) catch the scheduler faults that the bound cannot.
- While every live group is stalled, the active group moves to the next group with a live warp in every cycle. The rule allows it and no wait grows from it, but it is not a settled state.
- A branch that reaches the instruction buffer only after the entry before it has issued is not seen by the credit hold, so about one fetch per taken branch is still flushed (DR34).
- The draw of M038 to M049 put no rows on the scheduler, the instruction buffer or the write slots, whose lines changed since the previous draw, because each next line is taken from the file with the fewest rows. M046 is waived (`dv/mutants/waived.tsv`).
- The testbench sees at the ports that a warp exited with work still inside the block, not that the work sat in a collector, nor when a held write or a launch register write reaches its bank. The checkers' cover points show those cases.
- A duplicated writeback record for a warp that still has other records to be taken is not detected, as the interface specifies.
- Build C's parameter values are written twice, in `BUILD_C` of `gzws_pkg` and in `GZWS_PARAMS_c` of `rtl/gzws_params.mk`, and `syn/config.mk` repeats build R's values for a unit laid out alone. No check compares them.
- A test listed in `dv/tests/known_failing.list` counts as a known failure whatever makes it fail, so a listed run that fails for another reason, such as a data mismatch, is not reported as failed.
- `scripts/sim_build.sh` leaves the mark of the previous successful build in place while it builds again, so a run started outside make during a rebuild uses the old binary. Make waits for the build, so `make test` is not affected.
- A run stopped by an assertion ends without its end-of-run figures and without coverage data, because Verilator exits before the final blocks.
