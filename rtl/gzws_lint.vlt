`verilator_config

// the package also serves the testbench and both builds, so a parameter one build leaves unused is expected
lint_off -rule UNUSEDPARAM -file "*/gzws_pkg.sv"

// Every module that takes the bank sizes gets all three, and most use only one or two. The
// waiver needs -match, because a file waiver alone does not reach the lines of an include.
lint_off -rule UNUSEDPARAM -file "*/gzws_bank_sizes.svh" -match "*"

// the package still declares the sizes for the units that read them from it, so the size
// parameters and the widths of gzws_types.svh and gzws_bank_sizes.svh hide those names in
// the units that take them
lint_off -rule VARHIDDEN -file "*/gzws_types.svh"
lint_off -rule VARHIDDEN -file "*/gzws_bank_sizes.svh"
lint_off -rule VARHIDDEN -file "*/gzws_scoreboard.sv"
lint_off -rule VARHIDDEN -file "*/gzws_scoreboard_checker.sv"
lint_off -rule VARHIDDEN -file "*/gzws_scheduler.sv"
lint_off -rule VARHIDDEN -file "*/gzws_scheduler_checker.sv"
lint_off -rule VARHIDDEN -file "*/gzws_scheduler_bound_checker.sv"
lint_off -rule VARHIDDEN -file "*/gzws_scheduler_group_checker.sv"
lint_off -rule VARHIDDEN -file "*/gzws_scheduler_wait_checker.sv"
lint_off -rule VARHIDDEN -file "*/gzws_write_slots.sv"
lint_off -rule VARHIDDEN -file "*/gzws_write_slots_checker.sv"
lint_off -rule VARHIDDEN -file "*/gzws_writeback.sv"
lint_off -rule VARHIDDEN -file "*/gzws_writeback_checker.sv"
lint_off -rule VARHIDDEN -file "*/gzws_subwarp_count.sv"
lint_off -rule VARHIDDEN -file "*/gzws_reconv_merge.sv"
lint_off -rule VARHIDDEN -file "*/gzws_reconv_barrier.sv"
lint_off -rule VARHIDDEN -file "*/gzws_reconv_report.sv"
lint_off -rule VARHIDDEN -file "*/gzws_reconv_stack.sv"
lint_off -rule VARHIDDEN -file "*/gzws_dispatch.sv"
lint_off -rule VARHIDDEN -file "*/gzws_dispatch_checker.sv"
lint_off -rule VARHIDDEN -file "*/gzws_ibuf.sv"
lint_off -rule VARHIDDEN -file "*/gzws_ibuf_checker.sv"
lint_off -rule VARHIDDEN -file "*/gzws_csr.sv"
lint_off -rule VARHIDDEN -file "*/gzws_csr_checker.sv"
lint_off -rule VARHIDDEN -file "*/gzws_former.sv"
lint_off -rule VARHIDDEN -file "*/gzws_former_checker.sv"
lint_off -rule VARHIDDEN -file "*/gzws_launch.sv"
lint_off -rule VARHIDDEN -file "*/gzws_launch_checker.sv"
lint_off -rule VARHIDDEN -file "*/gzws_reconv.sv"
lint_off -rule VARHIDDEN -file "*/gzws_reconv_checker.sv"
lint_off -rule VARHIDDEN -file "*/gzws_reconv_mask_checker.sv"
lint_off -rule VARHIDDEN -file "*/gzws_top_checker.sv"
lint_off -rule VARHIDDEN -file "*/gzws_top_load_checker.sv"
lint_off -rule VARHIDDEN -file "*/gzws_top_issue_loss_checker.sv"
lint_off -rule VARHIDDEN -file "*/gzws_top_formal_checker.sv"
lint_off -rule VARHIDDEN -file "*/gzws_top.sv"
lint_off -rule VARHIDDEN -file "*/gzws_operand.sv"
lint_off -rule VARHIDDEN -file "*/gzws_operand_checker.sv"
lint_off -rule VARHIDDEN -file "*/gzws_operand_rows_checker.sv"
lint_off -rule VARHIDDEN -file "*/gzws_collector.sv"
lint_off -rule VARHIDDEN -file "*/gzws_collector_checker.sv"
lint_off -rule VARHIDDEN -file "*/gzws_bank_arbiter.sv"
lint_off -rule VARHIDDEN -file "*/gzws_regfile.sv"
