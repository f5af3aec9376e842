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
  one-row warps, and fetch groups whose wait is bounded by
  `GROUP_WAIT_LIMIT`.
- Scoreboard with pending-write counts per register (a large-warp write
  completes with its last sub-warp), RAW, WAW and WAR blocking, drain tracking
  per warp and a count of records still to be taken for the idle-record check.
- Reconvergence stack of 16 entries per warp (top in flops, the rest in one
  single-port RAM), uniform branches without a push, exit, barriers that count
  exited warps, and a stack-overflow trap.
- Register banks mapped by warp, row and register. Each bank serves a read
  that has waited three cycles, then a write, then the oldest read. Read data
  is forwarded from the banks to dispatch in the cycle it returns, so a
  sub-warp without conflicts is complete one cycle after it enters a
  collector, and a collector is refilled in the cycle it dispatches.
- Writes are held in slots per bank (per lane and bank in build C), records
  retire in the order they were taken on their port, and launch register
  writes are bounded by `LAUNCH_WAIT_LIMIT`.
- Launch port with slot reservation per workgroup, APB3 registers with trap and
  error records, counters and an interrupt, and a C register header
  (`include/gzws_regs.h`).

The interface, the instruction set used by the testbench and the stack rules
are specified in `doc/interface.rst`. The microarchitecture is described in
`doc/design.rst`, the registers in `doc/registers.rst`, the testbench, the
proofs and the test plan in `doc/verification.rst` and the design review in
`doc/design_review.rst`.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, one module per file, and the file lists `gzws_r.f` and `gzws_c.f` |
| `dv/checkers/` | bound assertion checkers and measurement probes |
| `dv/units/` | unit testbenches of the scoreboard, the reconvergence unit and the operand path |
| `dv/tb/`, `dv/model/` | top-level testbench and the transaction-level reference model |
| `dv/tests/` | kernels (`cases/`), OpenSSL-generated SM3 fixtures (`fixtures/`) and test lists |
| `dv/formal/` | SymbiYosys harnesses and their `.sby` files |
| `dv/coverage/`, `dv/mutants/` | coverage exclusions, and the mutant table (deliberate test bugs) |
| `syn/` | OpenROAD flow configuration, constraints, the RAM macro wrapper and the report checks |
| `include/` | C register header |

## Running

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy,
Icarus Verilog and the OpenROAD flow scripts with the ASAP7 platform, all
expected on PATH, and ccache, which the simulation builds use when it is
installed. The test command is

```
make lint test elab
```

`make lint` runs Verilator -Wall and slang on both builds. `make test` builds
one testbench binary per shipped build and per unit testbench, runs the unit
testbenches and every entry of `dv/tests/tests.list` and
`dv/tests/kernels.list` on its build, and ends with a line
`N passed, N failed`. A test named in `dv/tests/known_failing.list` is
reported with its reason and is not counted as failed. `make elab` reads both
builds into Yosys and fails on any latch, combinational loop, undriven wire or
multiply driven net. `make formal` runs the SymbiYosys checks, `make coverage`
merges the coverage data of every test of both builds, and `make mutants` runs
the mutant table. `make synth`, `make pnr` and `make gate` run the flow and the
gate-level check outside CI.

The testbench binaries carry line, branch and cover-point coverage, so
`make coverage` after `make test` reports on the runs that `make test` made
and runs nothing again. Compiled objects are kept by ccache in `build/ccache`,
and a mutant build then compiles only the few generated files that its fault
changes. CI runs `.ci/run`, which installs the system packages it is missing,
runs lint, elab and formal beside test, coverage and mutants, prints every
stage with its wall and processor time, and ends with the test count. On this
8-core machine a run of `.ci/run` took 2065 s in all (test 1234 s, then
mutants 827 s, with lint, elab and formal beside them), while two synthesis
runs used two of the cores. In that run the scheduler's formal task ran out of
its time limit and a coverage exclusion had gone stale, both mended since, and
`make coverage` was run again on its own.

Verilator gives a line point to each block of procedural statements and a
branch point to each if, else, case and ?: arm. A continuous assignment has no
line point, and only its ?: arms are counted as branches, so most of the
continuous assignments of the RTL are not measured by the line and branch
figures. Expression, toggle and FSM coverage are not collected, a generate
branch that neither shipped build elaborates has no points, and the exclusions
with their reasons are in `dv/coverage/exclusions`.

## Measured results

Figures from `make test` are printed by the kernel named, with its seed from
the test lists, and checked against the target where the kernel sets one.

| Figure | Target | Build R | Build C | Measured by |
|---|---|---|---|---|
| issue rate, dependency-free two-source ALU stream, full masks | 0.9 sub-warps per cycle | 1.000 | 0.999 | `make test` (`perf_issue_full`) |
| issue rate, same stream, one-row masks | 0.9 | 0.943 | 0.941 | `make test` (`perf_issue_row`) |
| issue rate, same stream, scattered masks (a quarter of the threads, one per lane in a random row) | 0.9 | 0.998 | 0.902 | `make test` (`perf_issue_scattered`) |
| collect latency median, writing records on about half of the cycles | 2 cycles or less | 1 | 1 | `make test` (`perf_collect_latency`) |
| collect latency 99th percentile, same stream | 6 cycles or less | 4 | 4 | `make test` (`perf_collect_latency`) |
| collect latency 99th percentile at full load (full, one-row, scattered masks) | 6 cycles or less | 4, 5, 3 | 4, 5, 5 | `make test` (`perf_issue_*`) |
| collect latency median and 99th percentile in the operand-path testbench, writes on half of the cycles | 2 and 6 | 2 and 4 | 2 and 4 | `make test` (`operand`, `operand_c`) |
| sub-warp rate of the operand path alone | 0.9 | 0.994 | 1.000 | `make test` (`operand`, `operand_c`) |
| issue-slot use, 16 warps, one load per eight ALU ops, load latency 100 to 300 | 70 % | 95.2 % | 96.0 % | `make test` (`perf_slot_use`) |
| issue rate at fetch-group sizes 1, 2, 4 and 16, full masks | 0.9 | | 0.999, 1.000, 0.999, 1.000 | `make perf-groups` |
| the same, one-row masks | 0.9 | | 0.942, 0.943, 0.939, 0.946 | `make perf-groups` |
| longest wait of a ready warp from ready outside the active group to its pick | see below | | 114 cycles (71 outside the group) | `make test` (`perf_issue_full-c`) |
| line coverage of the RTL, both builds merged, after 3 listed exclusions | 90 % | 100 % (423 of 423) | | `make coverage` |
| branch coverage of the RTL, both builds merged | 90 % | 100 % (477 of 477) | | `make coverage` |
| test-plan cover points hit | all | 26 of 26 | | `make coverage` |
| mutants killed or resolved | all 30 | 27 killed, 1 proved equivalent by eqy, 2 waived | | `make mutants` |

The scattered-mask rate of build C is the figure of the shipped four write
slots per queue and sixteen retirement entries per port. It was 0.891 with two
and eight, and over five seeds it is 0.901 to 0.911, so its margin over the
target is small. The fetch-group figures at scattered masks were measured with
the earlier two slots (0.890 to 0.894) and were not repeated. A warp outside
the active group waits `GROUP_WAIT_LIMIT` cycles before its group is pulled in,
and longer while the groups ahead of it serve their own overdue warps, which is
the 114-cycle figure.

`make formal` runs the SymbiYosys proofs at 8-thread warps on 4 lanes. The
first-release properties are proved unbounded by k-induction: each active
thread is emitted exactly once in exactly *k* sub-warps (variant R, and the
column-packing count of variant C), and no instruction is picked or reaches a
collector with a pending write on a source or destination, or with an unread
older source on its destination. The second-release properties are that the
collectors read each lane's own row exactly once and dispatch the words read
(unbounded on variant R, unbounded for the reads and bounded at 12 cycles for
the words on variant C), that a collector completes within a stated bound
(unbounded), that the reconverged mask equals the diverged mask less the
threads that exited in between (bounded at 22 cycles), and that a ready warp is
picked within 2 x `GROUP_WAIT_LIMIT` + `CREDIT_WAIT_LIMIT` + `NUM_WARPS` x 8
cycles (bounded at 48 cycles, run with the two limits set to 4 and 2). Cover
tasks show every case reached, and every property also runs as a bound
assertion in every top-level test. The table of proofs, with depths, covers and
run times, is in `doc/verification.rst`.

### Synthesis and layout

| Build | Cells | Area | Macros | Worst setup slack, slow corner, before placement | Measured by |
|---|---|---|---|---|---|
| R, full size | 397,759 | 142,604 µm² | 260 | +899.1 ps | `make synth` |
| C, full size | 603,785 | 166,432 µm² | 260 | +943.0 ps | `make synth` |

The worst setup path of build R runs from the launch port's register beat into
the launch unit's reservation state, and the input delay of a fifth of the
period is part of it. That of build C runs from the scheduler's reservation
register through the credit check and the pick into the credit counters.
Technology mapping takes about 35 minutes for build R and 85 minutes for build
C. Every register bank (1024 x 32) maps to four `fakeram7_256x32` macros and the
stack RAM (256 x 128) to four more, 260 macros in all, through
`syn/gzws_ram_1rw.sv`. The behavioral `rtl/gzws_ram_1rw.sv` stays the simulation
model, and `syn/fakeram7_256x32.sv` models the macro for the gate-level check.
The reduced build of `syn/gzws_layout.f` (4 warps of 32 threads on 8 lanes, 4
banks, 4 collectors, 64 registers, stack 8, variant R) still synthesizes to
145,604 cells with 32 macros, far past what routes in an hour here, so
`make pnr` lays out the units one by one at those sizes from one config and SDC.
The scheduler unit (3,810 cells) routes every net with no router DRC violation,
and its setup and hold slack are +599.5 ps and +1.6 ps at the slow corner and
+1101.7 ps and +20.8 ps at the fast corner. `make gate` started the reduced
build's synthesized netlist from X in Icarus: every valid and ready output,
`irq`, `apb_pready` and `apb_pslverr` leave reset known, and an APB read of the
identity register returns its value.

## Known issues

- Layout (`make pnr`) has passed for the scheduler unit only. The operand
  unit (38,150 cells, 32 macros) stopped at clock-tree synthesis with a hold
  violation of -369.5 ps on the macros' write-data pins after the repair
  buffer limit was reached, after one attempt, and the other units have not
  been laid out. 400 MHz is therefore shown before placement only.
- The top-level test `nodest_before_branch` (seed 6) fails on the synthesized
  netlist of the reduced build in Verilator (`make gate`): a START for a warp
  that is still being launched, at cycle 79, then wrong sub-warps. The same
  kernel passes on the RTL, also with the synthesis RAM wrapper and the macro
  model in place of the behavioral RAM, and the cause is not found.
- The proofs of the reconverged mask (22 cycles), of the variant C collector
  words (12 cycles) and of the wait bound (48 cycles, at wait limits of 4 and 2)
  are bounded. The hazard proof runs on variant R only in `make formal`.
- The scattered-mask issue rate of build C (0.901 to 0.911 over five seeds) is
  close to its target.
- The parameter sweep (including the ROWS = 1, ROWS = 16 and two-bank builds)
  is not run.
- The new write-slot module has no row in the mutant table, because no row's
  line was gone after the change and new rows are drawn only to refill the
  table.
- The testbench sees a warp exit with work still inside the block (dispatches
  after its STOP), not that the work sat in a collector, and it cannot see when
  a held write or a launch register write reaches its bank. Those cases are
  shown by the cover points of the checkers.
- A duplicated writeback record for a warp that still has other records to be
  taken is not detected, as the interface specifies.
