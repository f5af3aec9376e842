# Mutants

A mutant is a one-line fault in a unit's RTL, applied to a copy of the tree and run against the test that should catch it. The mutants check the tests, so a surviving mutant points at a missing or weak test. The product RTL never contains them.

## Table

`mutants.tsv` holds one row per mutant, with a header line and tab-separated columns.

| Column | Content |
|---|---|
| id | `M` and a three-digit number, never reused |
| file | RTL file, relative to the repository root |
| line | line number in that file |
| old | text of the line, without its indentation |
| new | text that replaces it |
| test | unit testbench name, or top-level test name from `dv/tests/tests.list` |

Rows are drawn once by `scripts/mutants_draw.sh COUNT` from the unit files in `rtl/` (the package and the top level are excluded). Half of the lines come from control logic (`if` and `case` conditions, assignments to state, valid, ready and enable signals) and half from the rest. Lines are shuffled by `shuf` with a fixed random source, so a draw repeats on the same tree. Each line gets one fault from this list, chosen from the line text:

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

The test is the unit testbench of the file when one exists (the operand testbench covers the collector, bank arbiter and register file), otherwise the first test in `dv/tests/tests.list`. A later draw only adds rows. A row is removed only when its mutant does not build or its line no longer holds the old text, and the table is committed before any run.

## Running

`make mutants` runs every row, and `scripts/mutants_run.sh ID...` runs the rows named. Every mutant is built in its own copy of `rtl/`, `dv/`, `scripts/` and the Makefile, and logs go to `build/mutants/`. Before the mutants run, each named test is run on the unmodified copy, and the rows of a test that fails there are reported as not run.

| Outcome | Meaning |
|---|---|
| killed | the test failed, including by its own cycle watchdog or an assertion |
| survived | the test passed with the fault in place |
| build error | the mutant did not compile |
| time-out | the wall-clock limit (`MUTANT_TIMEOUT`, 600 s) ran out |
| line gone | the line no longer holds the old text |

The run ends with `N killed, N survived, N not run` and fails when a mutant survives that is not waived, or when a row could not be run. A survivor needs a new test, or a proof with eqy or mcy that the fault is equivalent. At most two survivors are waived, each by a line in `waived.tsv` with its id and reason.

`make mutants-ci` runs only the rows whose file is named in `ci_units.list`, one RTL file name per line. A unit is added there once its own tests pass.
