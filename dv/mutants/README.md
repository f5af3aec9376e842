# Mutants

A mutant is a one-line fault in a unit's RTL, applied to a copy of the tree and run against the test that should catch it. The mutants check the tests, so a surviving mutant points at a missing or weak test. The product RTL never contains them.

## Table

`mutants.tsv` holds one row per mutant, with a header line and tab-separated columns.

| Column | Content |
|---|---|
| id | `M` and a three-digit number, never reused |
| file | RTL file, relative to the repository root |
| line | line number in that file, or `gone` when the text has left the file |
| old | text of the line, without its indentation |
| new | text that replaces it |
| test | test key, as reported by `make test` |

The test key also selects the build. A top-level key ends in `-c` when the entry runs on build C (`random_mixed-c`), and the unit testbench built on build C is `operand_c`. Every other key runs on build R, except the keys `lsu-NAME` of the load-store unit testbench, whose build is that of their entry in `dv/tests/lsu_tests.list`.

## Drawing rows

`scripts/mutants_draw.sh SIZE` brings the table to SIZE rows (30 by default). It draws from the unit files in `rtl/` (the package and the top level are excluded), and lines are shuffled by `shuf` with a fixed random source, so a draw repeats on the same tree. Files named after SIZE limit the draw to those files, and `--since REV` limits it further to the lines added or changed since that revision, so a unit that was added or rewritten gets rows of its own (`scripts/mutants_draw.sh --since ca5346e 33 rtl/gzws_write_slots.sv`). New rows are drawn so that half of the table is control logic (`if` and `case` conditions, assignments to state, valid, ready and enable signals), and each next line is taken from the file with the fewest rows so far. Each line gets one fault from this list, chosen from the line text:

| Operator | Fault |
|---|---|
| equality | `==` and `!=` swapped |
| logic | `&&` and `\|\|` swapped |
| arithmetic | `+` and `-` swapped |
| constant | `1'b1` and `1'b0` swapped, `'0` and `'1` swapped |
| inversion | `~` or `!` removed |
| comparison | `<` to `<=`, `>` to `>=`, `>=` to `>` |
| bitwise | `&` and `\|` swapped |
| index | `[i]` to `[i + 1]` |

The test of a new row comes from the coverage data of the last `make test`. It is the unit testbench of the file when that testbench runs the line (the operand testbench covers the collector, bank arbiter and register file, the reconvergence testbench the stack, barrier, merge and report files, and the L1 core testbench `lsu_core` the tags, MSHR, fill and data files of the load-store unit), otherwise the test that runs the innermost statement block around the line most often, on either build. A test whose last run took more than `MUTANT_TEST_CPU` seconds of processor time (120 by default, as Verilator reports it in the test log) is not chosen, which keeps the SM3 kernels and the build-C operand testbench out of `make mutants`. A line outside procedural code, which carries no coverage point, goes to the unit testbench or to `random_mixed`.

Rows are only added by later draws. Before it draws, the script checks every row against its file. When the old text is no longer at its line but stands at exactly one other line of the same file, the row moves to that line. When the text is gone, or stands at more than one line, the line column of the row becomes `gone`. The row stays in the table, so its id is not reused, and a run reports it without running it. A row whose text stands at more than one line can be moved by hand to the line with the same surroundings before the script is run. A row leaves the table only when its mutant does not build. The table is committed before any run.

## Running

`make mutants` runs every row, and `scripts/mutants_run.sh ID...` runs the rows named. Each test must first pass on the unmodified tree, and those runs are the results of `make test` when they are current, so they are not repeated. The rows of a test that fails there are reported as not run. Every mutant is then built in its own copy of `rtl/`, `dv/`, `scripts/` and the Makefile, `MUTANT_JOBS` at a time (the processor count by default), starting with the rows whose test took the most processor time in its unmutated run. The copies share the tree's compiler cache (`build/ccache`), so a mutant compiles only the few generated files that its fault changes. Logs go to `build/mutants/`. The binary of each mutant is made first and its test run after it. The processor time of each step (Verilator, the compiler and the test run) and the wall time of the mutant go to `build/mutants/seconds.tsv`, with the eqy check of a survivor counted in its total, and the report gives the build and run seconds of every row and their sums. A row whose processor time could not be read from `times` is left out of that file and shows no seconds in the report. `build/mutants/ID.build.log` keeps the Verilator log of the mutant's build, whose last line gives Verilator's own processor time.

| Outcome | Meaning |
|---|---|
| killed | the test failed, including by its own cycle watchdog or an assertion |
| survived | the test passed with the fault in place |
| proved equivalent | the test passed and eqy proved the mutated file equivalent to the original |
| waived | the test passed and `waived.tsv` gives the reason |
| build error | the mutant did not compile |
| time-out | the wall-clock limit (`MUTANT_TIMEOUT`, 1800 s, the limit of `make test`) ran out |
| line gone | the row is marked `gone` in the table |
| line changed, not relocated | the line no longer holds the old text, and the draw script has not been run since |

A mutant that hangs a kernel is killed by the testbench's cycle watchdog, which M031 reaches after about 11 minutes of processor time on `perf_issue_full-c`, so the wall-clock limit is not lower than that of `make test`. The L1 core testbench (`lsu_core`) stops at 200,000 cycles, about eight times its full run, and M064, which lets only stalled accesses leave the tag stage, is killed there in about 2 s.

The run ends with `N killed, N proved equivalent, N waived, N survived, N gone, N not run` and fails when a mutant survives that is not waived or proved equivalent, or when a row that is not gone could not be run. A survivor needs a new test, or a proof with eqy that the fault is equivalent (`eqy/ID.eqy`). The proof runs only when the mutant survives its test, in the same job, and reads the original file from `rtl/` as gold and the mutated file as gate. At most two survivors are waived, each by a line in `waived.tsv` with its id and reason.
