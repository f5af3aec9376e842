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

### Issue stage

- Two shipped builds from one source: build R (row packing, 4 collectors, one round-robin over all warps) and build C (column packing with per-lane bank arbitration, 8 collectors, fetch groups of 4 warps).
- Every size is a parameter of `gzws_top`, checked at elaboration, and the testbench runs at nine sweep points that reach both ends of every specified range on both variants.
- Scheduler with registered eligibility, live unit credits and former-queue space, a credit reservation that keeps a full warp from starving behind one-row warps, and fetch groups picked in two round-robin levels. A warp that has waited `GROUP_WAIT_LIMIT` cycles outside the active group joins the first level without moving the group.
- Scoreboard with pending-write counts per register, so a large-warp write completes with its last sub-warp, and RAW, WAW and WAR blocking.
- Reconvergence stack of 16 entries per warp (top in flops, the rest in one single-port RAM), uniform branches without a push, thread exit, workgroup barriers that count exited warps, and a stack-overflow trap.
- Register banks mapped by warp, row and register, each serving a read that has waited three cycles, then a write, then the oldest read. Read data is forwarded to dispatch, so a sub-warp without conflicts is complete one cycle after it enters a collector.
- Fetch credits held while a branch, jump or exit of the warp is unresolved.
- Writes held in slots per bank (per lane and bank in build C), records retired in order per port, and launch register beats written lane by lane.
- Launch port with slot reservation per workgroup, APB3 registers with trap and error records, counters and an interrupt, and a C register header (`include/gzws_regs.h`).
- One active-low reset. No port takes a transfer while `rst_n` is low, and the block runs correctly after a reset in mid-traffic.

### Load-store unit

`gzws_lsu` (file list `rtl/gzws_lsu.f`) sits on the issue stage's LSU dispatch and writeback ports and talks to the next memory level through one request and one response port.

```
 dispatch -> [A/B accept, slot, address] -> [C coalesce] -> [T tags, states] -> [D data] -> [S select] -> [R return] -> writeback
                                                 misses, stores |   ^ fill first                    ^ gather slots
                                     memory <- [request queue] <-+  [fill register, MSHR file] <- memory responses
```

- Gather slots (64) for accepted sub-warps, whose lanes are coalesced into line accesses, one per cycle, with registered ready at every stage.
- Non-blocking write-through L1 of 64 sets x 4 ways x 64 B: tags and way states in flops with a one-cycle lookup, data in 16 single-port column RAMs.
- 32 MSHRs of up to 8 waiting accesses, so the sub-warps of a large warp make one read per line. A store to a line being read never waits, and the line is then not installed.
- Sub-warps take effect in acceptance order. One in-order request queue and per-line order at the memory side keep that true through memory.
- Error records with an interrupt, invalidation by register, a drained flag, counters with stall cycles by cause, a C header (`include/gzws_lsu_regs.h`), and Murphi models of its protocol and pipeline (`make model`).

## Files

| Folder | Content |
|---|---|
| `doc/` | the interface specification with the instruction set and stack rules (`interface.rst`), the microarchitecture (`design.rst`), the registers (`registers.rst`), verification (`verification.rst`), synthesis and layout (`physical.rst`) and the design review (`design_review.rst`) |
| `rtl/` | RTL, one module per file, the headers of sized records (`gzws_types.svh`), of the bank sizes (`gzws_bank_sizes.svh`) and of the two bank mapping functions (`gzws_bank_of.svh`, `gzws_bank_address.svh`), the file list `gzws.f` and the parameters of the builds (`gzws_params.mk`) |
| `dv/checkers/` | bound assertion checkers and measurement probes |
| `dv/units/` | unit testbenches of the scoreboard, the reconvergence unit and the operand path |
| `dv/tb/`, `dv/model/` | top-level testbenches (one build, and a build R and a build C instance side by side) and the transaction-level reference model |
| `dv/elab/` | the two-instance netlist that `make elab` reads |
| `dv/tests/` | kernels (`cases/`), OpenSSL-generated SM3 fixtures (`fixtures/`), test lists and the sweep points |
| `dv/formal/` | SymbiYosys harnesses and their `.sby` files, and the eqy file of `make equiv` |
| `dv/coverage/`, `dv/mutants/` | coverage exclusions, and the mutant table |
| `syn/` | OpenROAD flow configuration, constraints, the RAM macro wrapper and the report checks |
| `include/` | C register header |
| `scripts/` | the build, run, summary, sweep, mutant and fixture scripts that the Makefile calls |
| **Load-store unit** | |
| `rtl/gzws_lsu*.sv`, `rtl/gzws_lsu_types.svh`, `rtl/gzws_lsu.f` | RTL of the unit, its records and file list |
| `dv/tb/tb_gzws_lsu.sv`, `dv/tb/gzws_lsu_mem_model.sv`, `dv/model/gzws_lsu_ref_model.sv`, `dv/tb/tb_gzws_cluster.sv`, `dv/elab/gzws_cluster.sv` | unit testbench, memory model, reference model of the memory rules, and the cluster testbench and netlist (the issue stage with the unit) |
| `dv/murphi/`, `doc/verification_lsu.rst` | Murphi models of the memory protocol and of the tag and data stages, and the unit's verification chapter |

## Running

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy, Icarus Verilog and the OpenROAD flow scripts with the ASAP7 platform, all expected on PATH, and ccache, which the simulation builds use when it is installed. Both builds compile `rtl/gzws.f`, and the parameters of `gzws_top` select the build: their defaults are build R, and `rtl/gzws_params.mk` gives those of build C and of the layout sizes. CI (`.ci/run`) runs `make lint` (Verilator -Wall and slang on both builds), `make test` (every entry of `dv/tests/tests.list` and `dv/tests/kernels.list`, ending with `N passed, N failed`, where a test named in `dv/tests/known_failing.list` is reported with its reason and not counted as failed), `make elab` (Yosys on both builds and on a netlist with an instance of each, failing on any latch, combinational loop, undriven or multiply driven net), `make formal`, `make coverage` and `make mutants`. Outside CI, `make sweep`, `make perf-seeds` and `make perf-groups` run the parameter sweep and the issue-rate sets, `make synth` synthesizes both builds at full size, `make pnr` lays out the whole top of build R (`BUILD=c` for build C) at the reduced sizes of `GZWS_PARAMS_layout` (4 warps of 32 threads on 2 lanes, 2 banks per lane, 2 collectors, 16 registers and a stack of 8), `make cells` counts cells per unit, `make gate` runs the final netlist, and `make equiv` proves with eqy that the whole top is equivalent to that of a reference commit. The load-store unit joins `make lint`, `make elab` (alone and in the cluster netlist) and `make test` (`dv/tests/lsu_tests.list` and `dv/tests/cluster_tests.list`, also run alone by `make test-lsu` and `make test-cluster`, while `make test-cluster-more` runs the cluster entries kept out of CI); `make synth BUILDS=lsu` and `make cells BUILD=lsu` synthesize it at its default sizes, and `make model` runs its Murphi models (Debian package rumur).

## Measured results

Every figure is from the target named, on the current RTL unless a commit is given. The `make test` and `make coverage` figures come from one run of `.ci/run` on commit f4fdb84. The "four collectors" column is build C with `NUM_COLLECTORS` = 4 (test build `c4`).

| Figure | Target | Build R | Build C | Four collectors | Measured by |
|---|---|---|---|---|---|
| issue rate, dependency-free two-source ALU stream, full masks | 0.9 sub-warps per cycle | 1.000 | 0.999 | 0.999 | `make test` (`perf_issue_full`, `perf_seeds_full-c4`) |
| issue rate, same stream, one-row masks | 0.9 | 0.965 | 0.957 | 0.965 | `make test` (`perf_issue_row`, `perf_seeds_row-c4`) |
| issue rate, same stream, scattered masks (a quarter of the threads, one per lane in a random row) | 0.9 | 0.999 | 0.951 | 0.938 | `make test` (`perf_issue_scattered`, `perf_seeds_scattered-c4`) |
| collect latency median and 99th percentile, writing records on about half of the cycles | 2 and 6 cycles or less | 1 and 4 | 1 and 4 | | `make test` (`perf_collect_latency`) |
| collect latency median at full writeback load, full, one-row and scattered masks | 2 (the kernels' own check) | 2, 3, 1 | 2, 3, 4 | 2, 2, 3 | `make test` (`perf_seeds_*`, seed 32) |
| collect latency 99th percentile at full writeback load, same masks | 6 cycles or less | 4, 5, 3 | 4, 5, 5 | | `make test` (`perf_issue_*`) |
| collect latency median and 99th percentile, and sub-warp rate, of the operand path alone, writes on half of the cycles | 2 and 6, and 0.9 | 2 and 4, and 0.995 | 2 and 4, and 1.000 | | `make test` (`operand`, `operand_c`) |
| issue-slot use, 16 warps, one load per eight ALU ops, load latency 100 to 300 | 70 % | 96.6 % | 95.8 % | | `make test` (`perf_slot_use`) |
| lowest issue rate over seeds 32 to 41, full, one-row and scattered masks | 0.9 | 0.9991, 0.9595, 0.9980 | 0.9991, 0.9548, 0.9407 | 0.9989, 0.9595, 0.9350 | `make perf-seeds` |
| issue rate at fetch-group sizes 1, 2, 4 and 16; full, one-row and scattered masks | 0.9 | | full 0.999, 0.999, 0.999, 1.000; one-row 0.961, 0.958, 0.958, 0.958; scattered 0.951, 0.945, 0.947, 0.947 | | `make perf-groups` |
| parameter sweep, 16 builds of 9 points | every run passes or is a listed known failure | 359 runs passed, none failed, 6 known failures (the rate kernels at `two_banks`) | | | `make sweep` |
| issue rate at 8 warps, 4 banks and 4 collectors, full, one-row and scattered masks | 0.9 | 0.998, 0.948, 0.997 | 0.998, 0.948, 0.915 | | `make sweep` (`eight_warps`) |
| collect latency median and 99th percentile at 8 warps, 4 banks and 4 collectors, writing records on about half of the cycles | 2 and 6 | 1 and 4 | 1 and 4 | | `make sweep` (`eight_warps`, `perf_collect_latency`) |
| issue rate with two banks per lane, full and one-row masks, and the stream of `perf_collect_latency` | none (two single-port banks bound it at 0.67, and at 0.8 where half of the instructions write) | 0.656, 0.629 and 0.764 | 0.656, 0.629 and 0.764 | | `make sweep` (`two_banks`) |
| longest wait of a warp from ready outside the active group to its pick | | | 70 cycles | | `make test` (`perf_issue_full-c`) |
| longest wait of a ready warp for its pick, against the bound computed from the gaps measured in that wait | the bound | 782 against 45,197 cycles | 773 against 41,206 cycles | | `make test` (`credit_exhaust`) |
| line and branch coverage of the RTL, both builds and the load-store unit's unit testbenches merged | 90 % | 100 % (612 of 612 lines after 3 listed exclusions, 675 of 675 branches) | | | `make coverage` |
| test-plan cover points hit, the same runs merged | all | 77 of 77 (47 of them the load-store unit's) | | | `make coverage` |
| SymbiYosys proofs at 8-thread warps on 4 lanes, both variants | every task passes | passed, every task of the six files | | | `make formal` |
| mutants of the 65 rows (M050 to M065 on the load-store unit), every row not gone killed or resolved | at most two waived | 54 killed, 3 proved equivalent by eqy (M026, M028, M053), 2 waived (M046, M059), 6 gone (M012, M022 to M025, M033), on commit 2bcc189 | | | `make mutants` |
| full-size synthesis of build R at 400 MHz, setup slack at the slow corner | not negative | met (+823.1 ps) | | | `make synth` |
| full-size synthesis of build C at 400 MHz, setup slack at the slow corner | not negative | | met (+902.5 ps) | | `make synth` |
| layout of the whole top at the layout sizes, 400 MHz, slow and fast corners | every net routed, no router DRC violation, no negative setup or hold slack | passed on commit 622568b: 60,888 of 60,888 nets routed, 0 violations, setup and hold slack +542.2 and +30.4 ps (WC), +1560.2 and +24.8 ps (BC) | passed on commit 7e83339: 61,824 of 61,824 nets routed, 0 violations, setup and hold slack +557.3 and +17.6 ps (WC), +1510.4 and +26.5 ps (BC) | | `make pnr`, `make pnr BUILD=c` |
| kernel `random_sixteen` on the final netlist of that layout, and every control output known after reset from X | passes | passed | passed | | `make gate`, `make gate BUILD=c` |
| the same on the synthesized netlist of the layout sizes | passes | passed | passed | | `make gate GATE_STAGE=synth`, `make gate GATE_STAGE=synth BUILD=c` |
| issue-stage RTL and flow files of the layouts against the current ones | the same | no file differs from commit 622568b (R) or 7e83339 (C) | | | `git diff` |
| CI wall and processor time in a clean clone, both blocks, 6 jobs beside a layout run (commit 2bcc189) | half an hour, 7,000 s | 1,435 s and 5,854 s | | | `.ci/run` |

The collect-latency median of 2 is the specification's target at half writeback load. The `perf_seeds_*` kernels check it at full load as well, and the runs that miss that stricter check are known failures.

The load-store unit's figures, at its default sizes:

| Figure | Target | Result | Measured by |
|---|---|---|---|
| load-hit stream of one-line sub-warps, in and out | 0.95 sub-warps per cycle | 1.000 and 1.000 | `make test` (`lsu-perf_hit_rate`) |
| hit latency, dispatch handshake to `writeback_valid` | 8 cycles or less | 8 | `make test` (`lsu-perf_hit_latency`) |
| memory reads per distinct line, full-warp load, unit-stride and broadcast, R and C shapes | 1 | 1 | `make test` (`lsu-perf_line_reads_r`, `lsu-perf_line_reads_c`) |
| issue-slot use with the issue stage: 16 full warps, a missing unit-stride load per eight ALU ops, memory latency 100 to 300 | 70 % | 95.1 % (build R), 95.7 % (build C) | `make test` (`cluster-perf_cluster_slot_use`, `cluster-perf_cluster_slot_use-c`) |
| synthesis at 400 MHz, setup slack at the slow corner before placement | not negative | met (+1108.3 ps), 339,944 cells, on commit b3f6c6e | `make synth BUILDS=lsu` |

## Release status

Release 1.0 is build R on commit 2b476a3. Its whole top was laid out on that commit at the layout sizes and passed `make pnr` and `make gate`.

Release 2.0 adds build C on commit b21c14f, whose build C layout passed `make pnr BUILD=c` and `make gate BUILD=c`. Build R keeps the layout of commit 2b476a3, and `make equiv` proved the whole top of build R on commit b21c14f equivalent to it at the layout sizes.

Release 3.0 is commit ff3d404. It adds the parameter sweep over the points of `dv/tests/sweep.list`, barriers that count exited warps, the stack-overflow trap and reset under traffic. Its layouts are those of commit 2b476a3 (build R) and commit b21c14f (build C). On commit ff3d404, `make equiv` proved build R equivalent to commit 2b476a3, and `make equiv BUILD=c EQUIV_REF=b21c14f` proved build C equivalent to commit b21c14f, both at the layout sizes. `make gate` did not build its testbench on this commit. With that fixed (commit 5dd9f38, testbench only), `make gate GATE_STAGE=synth` passes on the synthesized netlists of both builds at the layout sizes.

The issue stage's current RTL differs from release 3.0 in one respect: a fetched instruction is taken only while its warp has a credit. Its build R layout (commit 622568b) passed `make pnr` and `make gate`, and its build C layout (commit 7e83339) passed `make pnr BUILD=c` and `make gate BUILD=c`. No issue-stage RTL or flow file differs between those commits and the current one. The load-store unit is on the current RTL only and is not part of a release (known issues).

## Known issues

- The load-store unit is not a release: it has no SymbiYosys proofs yet, its coverage comes from its unit testbenches alone (its top-level and cluster binaries are built without coverage), and the sweep of its parameter ranges and its layout have not been run.
- The gather slots of the load-store unit hold their data words in 32,768 flops (about 190,000 cells); one-read one-write arrays, which the plan allows, have not been compared. Its hit latency of 8 cycles is exactly its target.
- `make equiv` against the release layouts no longer applies, because the credit check of fetched instructions changed what the block does. `make pnr PNR_UNITS=units` has not been run on the current RTL, and `make equiv EQUIV_SIZE=full` has not been completed on any RTL, so the equivalence is shown at the layout sizes only (`doc/verification.rst`, Equivalence).
- Listed known failures: the collect-latency median at full writeback load is above the `perf_seeds_*` kernels' check of 2 on three one-row runs of each of builds R and C and on every scattered run of build C, also at four collectors; at the `two_banks` sweep point the three rate kernels miss their own checks, because two single-port banks bound the issue rate below 0.9.
- The scheduler's wait bound is 1315 cycles at the shipped sizes, far above the measured waits, so kernels with tight limits of their own catch the scheduler faults that the bound cannot.
- While every live group is stalled, the active group moves to the next group with a live warp in every cycle, which the rule allows and from which no wait grows.
- A branch that reaches the instruction buffer only after the entry before it has issued is not seen by the credit hold, so about one fetch per taken branch is still flushed (DR34).
- The draw of M038 to M049 put no rows on the scheduler, the instruction buffer or the write slots. M046 is waived (`dv/mutants/waived.tsv`).
- The testbench sees at the ports that a warp exited with work still inside the block, not that the work sat in a collector, nor when a held write or a launch register write reaches its bank. The checkers' cover points show those cases.
- A duplicated writeback record for a warp that still has other records to be taken is not detected, as the interface specifies. A record is also judged only at the head of its port's queue, not when it is taken, so a stray record taken while an earlier one waits counts for a warp that issues in the next cycle. Two ports can each deliver a record of a warp that owes one, which wraps its owed count, and a stray record returns a unit credit. Only a unit model that breaks the writeback rules reaches these.
- An ALU instruction with both `branch` and `dst_valid` set is not specified. The former checker and the testbench expect different tags for it, and no test sends one.
- `scripts/sim_build.sh` leaves the mark of the previous build in place while it builds again, so a run started outside make during a rebuild uses the old binary. A test result is remade only when its binary changes, so `make perf-seeds`, or `make coverage` without `make test` first, can report runs of an earlier kernel file.
- A run stopped by an assertion ends without its end-of-run figures and without coverage data, because Verilator exits before the final blocks.
