`verilator_config

// the package also serves the testbench and both builds, so a parameter one build leaves unused is expected
lint_off -rule UNUSEDPARAM -file "*/gzws_pkg.sv"

// Every module that takes the bank sizes gets all three, and most use only one or two. The
// waiver needs -match, because a file waiver alone does not reach the lines of an include.
lint_off -rule UNUSEDPARAM -file "*/gzws_bank_sizes.svh" -match "*"

