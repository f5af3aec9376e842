module gzws_top
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS = BUILD_R.num_warps,
    parameter int WARP_WIDTH = BUILD_R.warp_width,
    parameter int NUM_LANES = BUILD_R.num_lanes,
    parameter int NUM_BANKS = BUILD_R.num_banks,
    parameter int NUM_COLLECTORS = BUILD_R.num_collectors,
    parameter int NUM_REGS = BUILD_R.num_regs,
    parameter int STACK_DEPTH = BUILD_R.stack_depth,
    parameter int GROUP_SIZE = NUM_WARPS,
    parameter variant_e VARIANT = BUILD_R.variant,
    parameter int GROUP_WAIT_LIMIT = BUILD_R.group_wait_limit,
    parameter int CREDIT_WAIT_LIMIT = BUILD_R.credit_wait_limit,
    `include "gzws_bank_sizes.svh"
    localparam int OPERAND_READS = NUM_COLLECTORS * NUM_SOURCES,
    `include "gzws_types.svh"
) (
    input logic clk,
    input logic rst_n,

    // fetch
    input  logic         fetch_instr_valid,
    input  fetch_instr_t fetch_instr,
    output logic         fetch_ctrl_valid,
    output fetch_ctrl_t  fetch_ctrl,
    output logic         fetch_credit_valid,
    output warp_t        fetch_credit_warp,

    // launch
    input  logic         launch_valid,
    output logic         launch_ready,
    input  launch_beat_t launch_beat,

    // dispatch, one port per execution unit
    output logic      [NUM_EXEC_UNITS-1:0] dispatch_valid,
    input  logic      [NUM_EXEC_UNITS-1:0] dispatch_ready,
    output dispatch_t [NUM_EXEC_UNITS-1:0] dispatch_subwarp,

    // writeback, one port per execution unit
    input  logic       [NUM_EXEC_UNITS-1:0] writeback_valid,
    output logic       [NUM_EXEC_UNITS-1:0] writeback_ready,
    input  writeback_t [NUM_EXEC_UNITS-1:0] writeback_record,

    // completion
    output logic  done_valid,
    output done_t done,

    // registers
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [CSR_ADDR_W-1:0] apb_paddr,
    input  logic [          31:0] apb_pwdata,
    output logic [          31:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,
    output logic                  irq
);

  // configurations the RTL cannot take
  if ((WARP_WIDTH & (WARP_WIDTH - 1)) != 0 || (NUM_LANES & (NUM_LANES - 1)) != 0 ||
      (NUM_BANKS & (NUM_BANKS - 1)) != 0 || (NUM_REGS & (NUM_REGS - 1)) != 0)
  begin : g_power_of_two
    $fatal(1, "WARP_WIDTH, NUM_LANES, NUM_BANKS and NUM_REGS must be powers of two");
  end
  if (NUM_LANES > WARP_WIDTH) begin : g_lanes_in_warp
    $fatal(1, "NUM_LANES must be at most WARP_WIDTH");
  end
  if (GROUP_SIZE < 1 || GROUP_SIZE > NUM_WARPS) begin : g_group_size_range
    $fatal(1, "GROUP_SIZE must be 1 to NUM_WARPS");
  end
  if (GROUP_WAIT_LIMIT < 1 || CREDIT_WAIT_LIMIT < 1) begin : g_wait_limit_range
    $fatal(1, "GROUP_WAIT_LIMIT and CREDIT_WAIT_LIMIT must be at least 1");
  end

  // Sizes outside the specified ranges elaborate with a warning only, because the layout
  // flow builds the block at 2 lanes to keep the routing time practical. The synthesis
  // frontend (read_slang) cannot elaborate $warning, so synthesis skips the check.
`ifndef SYNTHESIS
  if (NUM_WARPS < 4 || NUM_WARPS > 32 || WARP_WIDTH < 32 || WARP_WIDTH > 128 ||
      NUM_LANES < 8 || NUM_LANES > 32 || NUM_BANKS < 2 || NUM_BANKS > 8 ||
      NUM_COLLECTORS < 2 || NUM_COLLECTORS > 8 || NUM_REGS < 16 || NUM_REGS > 128 ||
      STACK_DEPTH < 8 || STACK_DEPTH > 32) begin : g_specified_ranges
    $warning("the configuration is outside the specified ranges");
  end
`endif

  // launch
  logic launch_writeback_valid;
  launch_write_t launch_writeback_write;
  logic writeback_launch_ready;
  logic launch_warp_start_valid;
  warp_start_t launch_warp_start;
  errors_t launch_csr_error;

  // instruction buffer
  logic [NUM_WARPS-1:0] ibuf_head_valid;
  instr_t [NUM_WARPS-1:0] ibuf_head_instr;
  errors_t ibuf_csr_error;

  // scheduler
  logic sched_ibuf_pop_valid_s0;
  warp_t sched_ibuf_pop_warp_s0;
  logic sched_issue_valid_s1;
  issue_t sched_issue_s1;
  logic sched_csr_idle;

  // scoreboard
  logic [NUM_WARPS-1:0] scoreboard_sched_pass;
  logic [NUM_WARPS-1:0] scoreboard_sched_long_wait;
  logic [NUM_WARPS-1:0] scoreboard_warp_drained;
  logic [NUM_WARPS-1:0] scoreboard_writeback_owed;

  // reconvergence
  logic [NUM_WARPS-1:0] reconv_sched_ready;
  mask_t [NUM_WARPS-1:0] reconv_sched_mask;
  count_t [NUM_WARPS-1:0] reconv_sched_count;
  logic [NUM_WARPS-1:0] reconv_sched_barrier_wait;
  logic [NUM_WARPS-1:0] reconv_sched_stopped;
  logic [NUM_WARPS-1:0] reconv_warp_live;
  logic reconv_ibuf_ctrl_valid;
  fetch_ctrl_t reconv_ibuf_ctrl;
  logic reconv_csr_trap_valid;
  trap_t reconv_csr_trap;

  // former
  logic former_sched_queue_pop;
  logic former_operand_alloc_valid_c0;
  subwarp_t former_operand_alloc_c0;
  logic operand_former_ready_c0;
  source_read_t [FORMER_READS-1:0] former_scoreboard_reads;
  logic former_csr_subwarp;

  // operand collectors and register file
  source_read_t [OPERAND_READS-1:0] operand_scoreboard_reads;
  logic [NUM_COLLECTORS-1:0] operand_dispatch_busy;
  logic [NUM_COLLECTORS-1:0] operand_dispatch_complete;
  unit_e [NUM_COLLECTORS-1:0] operand_dispatch_unit;
  dispatch_t [NUM_COLLECTORS-1:0] operand_dispatch_subwarp;
  logic [NUM_COLLECTORS-1:0][NUM_COLLECTORS-1:0] operand_dispatch_older;
  logic [NUM_COLLECTORS-1:0] dispatch_operand_take;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0] operand_writeback_bank_urgent;

  // writeback
  logic [NUM_LANES-1:0][NUM_BANKS-1:0] writeback_operand_write_valid;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0][BANK_ADDR_W-1:0] writeback_operand_write_address;
  data_t [NUM_LANES-1:0][NUM_BANKS-1:0] writeback_operand_write_data;
  logic [NUM_EXEC_UNITS-1:0] writeback_scoreboard_release_valid;
  release_t [NUM_EXEC_UNITS-1:0] writeback_scoreboard_release;
  logic [NUM_EXEC_UNITS-1:0] writeback_sched_credit_return;
  logic writeback_reconv_branch_valid;
  branch_record_t writeback_reconv_branch;
  errors_t writeback_csr_error;
  logic [NUM_EXEC_UNITS-1:0] writeback_scoreboard_taken_valid;
  warp_t [NUM_EXEC_UNITS-1:0] writeback_scoreboard_taken_warp;

  gzws_launch #(
      .NUM_WARPS (NUM_WARPS),
      .WARP_WIDTH(WARP_WIDTH),
      .NUM_LANES (NUM_LANES),
      .NUM_REGS  (NUM_REGS)
  ) u_launch (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .launch_valid           (launch_valid),
      .launch_ready           (launch_ready),
      .launch_beat            (launch_beat),
      .launch_writeback_valid (launch_writeback_valid),
      .launch_writeback_write (launch_writeback_write),
      .writeback_launch_ready (writeback_launch_ready),
      .launch_warp_start_valid(launch_warp_start_valid),
      .launch_warp_start      (launch_warp_start),
      .done_valid             (done_valid),
      .done                   (done),
      .launch_csr_error       (launch_csr_error)
  );

  gzws_ibuf #(
      .NUM_WARPS (NUM_WARPS),
      .WARP_WIDTH(WARP_WIDTH),
      .NUM_LANES (NUM_LANES),
      .NUM_REGS  (NUM_REGS)
  ) u_ibuf (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .fetch_instr_valid      (fetch_instr_valid),
      .fetch_instr            (fetch_instr),
      .fetch_ctrl_valid       (fetch_ctrl_valid),
      .fetch_ctrl             (fetch_ctrl),
      .fetch_credit_valid     (fetch_credit_valid),
      .fetch_credit_warp      (fetch_credit_warp),
      .reconv_ibuf_ctrl_valid (reconv_ibuf_ctrl_valid),
      .reconv_ibuf_ctrl       (reconv_ibuf_ctrl),
      .sched_ibuf_pop_valid_s0(sched_ibuf_pop_valid_s0),
      .sched_ibuf_pop_warp_s0 (sched_ibuf_pop_warp_s0),
      .reconv_sched_ready     (reconv_sched_ready),
      .ibuf_head_valid        (ibuf_head_valid),
      .ibuf_head_instr        (ibuf_head_instr),
      .ibuf_csr_error         (ibuf_csr_error)
  );

  gzws_scheduler #(
      .NUM_WARPS        (NUM_WARPS),
      .WARP_WIDTH       (WARP_WIDTH),
      .NUM_LANES        (NUM_LANES),
      .NUM_REGS         (NUM_REGS),
      .GROUP_SIZE       (GROUP_SIZE),
      .GROUP_WAIT_LIMIT (GROUP_WAIT_LIMIT),
      .CREDIT_WAIT_LIMIT(CREDIT_WAIT_LIMIT)
  ) u_scheduler (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .ibuf_head_valid              (ibuf_head_valid),
      .ibuf_head_instr              (ibuf_head_instr),
      .reconv_sched_ready           (reconv_sched_ready),
      .reconv_sched_mask            (reconv_sched_mask),
      .reconv_sched_count           (reconv_sched_count),
      .reconv_sched_barrier_wait    (reconv_sched_barrier_wait),
      .reconv_sched_stopped         (reconv_sched_stopped),
      .reconv_warp_live             (reconv_warp_live),
      .scoreboard_sched_pass        (scoreboard_sched_pass),
      .scoreboard_sched_long_wait   (scoreboard_sched_long_wait),
      .writeback_sched_credit_return(writeback_sched_credit_return),
      .former_sched_queue_pop       (former_sched_queue_pop),
      .launch_warp_start_valid      (launch_warp_start_valid),
      .launch_warp_start            (launch_warp_start),
      .sched_ibuf_pop_valid_s0      (sched_ibuf_pop_valid_s0),
      .sched_ibuf_pop_warp_s0       (sched_ibuf_pop_warp_s0),
      .sched_issue_valid_s1         (sched_issue_valid_s1),
      .sched_issue_s1               (sched_issue_s1),
      .sched_csr_idle               (sched_csr_idle)
  );

  gzws_scoreboard #(
      .NUM_WARPS     (NUM_WARPS),
      .WARP_WIDTH    (WARP_WIDTH),
      .NUM_LANES     (NUM_LANES),
      .NUM_COLLECTORS(NUM_COLLECTORS),
      .NUM_REGS      (NUM_REGS)
  ) u_scoreboard (
      .clk                               (clk),
      .rst_n                             (rst_n),
      .ibuf_head_valid                   (ibuf_head_valid),
      .ibuf_head_instr                   (ibuf_head_instr),
      .sched_issue_valid_s1              (sched_issue_valid_s1),
      .sched_issue_s1                    (sched_issue_s1),
      .former_scoreboard_reads           (former_scoreboard_reads),
      .operand_scoreboard_reads          (operand_scoreboard_reads),
      .writeback_scoreboard_taken_valid  (writeback_scoreboard_taken_valid),
      .writeback_scoreboard_taken_warp   (writeback_scoreboard_taken_warp),
      .writeback_scoreboard_release_valid(writeback_scoreboard_release_valid),
      .writeback_scoreboard_release      (writeback_scoreboard_release),
      .launch_warp_start_valid           (launch_warp_start_valid),
      .launch_warp_start                 (launch_warp_start),
      .scoreboard_sched_pass             (scoreboard_sched_pass),
      .scoreboard_sched_long_wait        (scoreboard_sched_long_wait),
      .scoreboard_warp_drained           (scoreboard_warp_drained),
      .scoreboard_writeback_owed         (scoreboard_writeback_owed)
  );

  gzws_reconv #(
      .NUM_WARPS  (NUM_WARPS),
      .WARP_WIDTH (WARP_WIDTH),
      .NUM_LANES  (NUM_LANES),
      .NUM_REGS   (NUM_REGS),
      .STACK_DEPTH(STACK_DEPTH),
      .VARIANT    (VARIANT)
  ) u_reconv (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .ibuf_head_valid              (ibuf_head_valid),
      .ibuf_head_instr              (ibuf_head_instr),
      .sched_issue_valid_s1         (sched_issue_valid_s1),
      .sched_issue_s1               (sched_issue_s1),
      .writeback_reconv_branch_valid(writeback_reconv_branch_valid),
      .writeback_reconv_branch      (writeback_reconv_branch),
      .scoreboard_warp_drained      (scoreboard_warp_drained),
      .launch_warp_start_valid      (launch_warp_start_valid),
      .launch_warp_start            (launch_warp_start),
      .reconv_sched_ready           (reconv_sched_ready),
      .reconv_sched_mask            (reconv_sched_mask),
      .reconv_sched_count           (reconv_sched_count),
      .reconv_sched_barrier_wait    (reconv_sched_barrier_wait),
      .reconv_sched_stopped         (reconv_sched_stopped),
      .reconv_warp_live             (reconv_warp_live),
      .reconv_ibuf_ctrl_valid       (reconv_ibuf_ctrl_valid),
      .reconv_ibuf_ctrl             (reconv_ibuf_ctrl),
      .done_valid                   (done_valid),
      .done                         (done),
      .reconv_csr_trap_valid        (reconv_csr_trap_valid),
      .reconv_csr_trap              (reconv_csr_trap)
  );

  gzws_former #(
      .NUM_WARPS (NUM_WARPS),
      .WARP_WIDTH(WARP_WIDTH),
      .NUM_LANES (NUM_LANES),
      .NUM_REGS  (NUM_REGS),
      .VARIANT   (VARIANT)
  ) u_former (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .sched_issue_valid_s1         (sched_issue_valid_s1),
      .sched_issue_s1               (sched_issue_s1),
      .former_sched_queue_pop       (former_sched_queue_pop),
      .former_operand_alloc_valid_c0(former_operand_alloc_valid_c0),
      .former_operand_alloc_c0      (former_operand_alloc_c0),
      .operand_former_ready_c0      (operand_former_ready_c0),
      .former_scoreboard_reads      (former_scoreboard_reads),
      .former_csr_subwarp           (former_csr_subwarp)
  );

  gzws_operand #(
      .NUM_WARPS     (NUM_WARPS),
      .WARP_WIDTH    (WARP_WIDTH),
      .NUM_LANES     (NUM_LANES),
      .NUM_BANKS     (NUM_BANKS),
      .NUM_COLLECTORS(NUM_COLLECTORS),
      .NUM_REGS      (NUM_REGS),
      .VARIANT       (VARIANT)
  ) u_operand (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .former_operand_alloc_valid_c0  (former_operand_alloc_valid_c0),
      .former_operand_alloc_c0        (former_operand_alloc_c0),
      .operand_former_ready_c0        (operand_former_ready_c0),
      .operand_scoreboard_reads       (operand_scoreboard_reads),
      .operand_dispatch_busy          (operand_dispatch_busy),
      .operand_dispatch_complete      (operand_dispatch_complete),
      .operand_dispatch_unit          (operand_dispatch_unit),
      .operand_dispatch_subwarp       (operand_dispatch_subwarp),
      .operand_dispatch_older         (operand_dispatch_older),
      .dispatch_operand_take          (dispatch_operand_take),
      .writeback_operand_write_valid  (writeback_operand_write_valid),
      .writeback_operand_write_address(writeback_operand_write_address),
      .writeback_operand_write_data   (writeback_operand_write_data),
      .operand_writeback_bank_urgent  (operand_writeback_bank_urgent)
  );

  gzws_dispatch #(
      .NUM_WARPS     (NUM_WARPS),
      .WARP_WIDTH    (WARP_WIDTH),
      .NUM_LANES     (NUM_LANES),
      .NUM_COLLECTORS(NUM_COLLECTORS),
      .NUM_REGS      (NUM_REGS)
  ) u_dispatch (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .operand_dispatch_busy    (operand_dispatch_busy),
      .operand_dispatch_complete(operand_dispatch_complete),
      .operand_dispatch_unit    (operand_dispatch_unit),
      .operand_dispatch_subwarp (operand_dispatch_subwarp),
      .operand_dispatch_older   (operand_dispatch_older),
      .dispatch_operand_take    (dispatch_operand_take),
      .dispatch_valid           (dispatch_valid),
      .dispatch_ready           (dispatch_ready),
      .dispatch_subwarp         (dispatch_subwarp)
  );

  gzws_writeback #(
      .NUM_WARPS (NUM_WARPS),
      .WARP_WIDTH(WARP_WIDTH),
      .NUM_LANES (NUM_LANES),
      .NUM_BANKS (NUM_BANKS),
      .NUM_REGS  (NUM_REGS),
      .VARIANT   (VARIANT)
  ) u_writeback (
      .clk                               (clk),
      .rst_n                             (rst_n),
      .writeback_valid                   (writeback_valid),
      .writeback_ready                   (writeback_ready),
      .writeback_record                  (writeback_record),
      .launch_writeback_valid            (launch_writeback_valid),
      .launch_writeback_write            (launch_writeback_write),
      .writeback_launch_ready            (writeback_launch_ready),
      .operand_writeback_bank_urgent     (operand_writeback_bank_urgent),
      .writeback_operand_write_valid     (writeback_operand_write_valid),
      .writeback_operand_write_address   (writeback_operand_write_address),
      .writeback_operand_write_data      (writeback_operand_write_data),
      .scoreboard_writeback_owed         (scoreboard_writeback_owed),
      .writeback_scoreboard_taken_valid  (writeback_scoreboard_taken_valid),
      .writeback_scoreboard_taken_warp   (writeback_scoreboard_taken_warp),
      .writeback_scoreboard_release_valid(writeback_scoreboard_release_valid),
      .writeback_scoreboard_release      (writeback_scoreboard_release),
      .writeback_sched_credit_return     (writeback_sched_credit_return),
      .writeback_reconv_branch_valid     (writeback_reconv_branch_valid),
      .writeback_reconv_branch           (writeback_reconv_branch),
      .writeback_csr_error               (writeback_csr_error)
  );

  gzws_csr #(
      .NUM_WARPS     (NUM_WARPS),
      .WARP_WIDTH    (WARP_WIDTH),
      .NUM_LANES     (NUM_LANES),
      .NUM_BANKS     (NUM_BANKS),
      .NUM_COLLECTORS(NUM_COLLECTORS),
      .NUM_REGS      (NUM_REGS),
      .STACK_DEPTH   (STACK_DEPTH),
      .GROUP_SIZE    (GROUP_SIZE),
      .VARIANT       (VARIANT)
  ) u_csr (
      .clk                  (clk),
      .rst_n                (rst_n),
      .apb_psel             (apb_psel),
      .apb_penable          (apb_penable),
      .apb_pwrite           (apb_pwrite),
      .apb_paddr            (apb_paddr),
      .apb_pwdata           (apb_pwdata),
      .apb_prdata           (apb_prdata),
      .apb_pready           (apb_pready),
      .apb_pslverr          (apb_pslverr),
      .irq                  (irq),
      .launch_csr_error     (launch_csr_error),
      .ibuf_csr_error       (ibuf_csr_error),
      .writeback_csr_error  (writeback_csr_error),
      .reconv_csr_trap_valid(reconv_csr_trap_valid),
      .reconv_csr_trap      (reconv_csr_trap),
      .reconv_warp_live     (reconv_warp_live),
      .former_csr_subwarp   (former_csr_subwarp),
      .sched_csr_idle       (sched_csr_idle)
  );

endmodule
