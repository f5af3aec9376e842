`verilator_config

// the package also serves the testbench and both builds, so a parameter one build leaves unused is expected
lint_off -rule UNUSEDPARAM -file "*/gzws_pkg.sv"
