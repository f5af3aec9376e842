module gzws_cluster
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS = BUILD_R.num_warps,
    parameter int WARP_WIDTH = BUILD_R.warp_width,
    parameter int NUM_LANES = BUILD_R.num_lanes,
    parameter int NUM_BANKS = BUILD_R.num_banks,
    parameter int NUM_COLLECTORS = BUILD_R.num_collectors,
    parameter int NUM_REGS = BUILD_R.num_regs,
    parameter int STACK_DEPTH = BUILD_R.stack_depth,
    parameter int GROUP_SIZE = BUILD_R.group_size,
    parameter variant_e VARIANT = BUILD_R.variant,
    parameter int GROUP_WAIT_LIMIT = BUILD_R.group_wait_limit,
    parameter int CREDIT_WAIT_LIMIT = BUILD_R.credit_wait_limit,
    parameter int L1_SETS = 64,
    parameter int L1_WAYS = 4,
    parameter int NUM_MSHRS = 32,
    parameter int MSHR_TARGETS = 8,
    parameter int NUM_SLOTS = 64,
    parameter int MEM_QUEUE_DEPTH = 4,
    `include "gzws_types.svh"
    ,
    `include "gzws_lsu_types.svh"
    ,
    // the ALU, MUL and SFU keep their unit index on the cluster's ports
    localparam int NUM_OUTER_UNITS = int'(UNIT_LSU)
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

    // dispatch and writeback of the other units
    output logic       [NUM_OUTER_UNITS-1:0] dispatch_valid,
    input  logic       [NUM_OUTER_UNITS-1:0] dispatch_ready,
    output dispatch_t  [NUM_OUTER_UNITS-1:0] dispatch_subwarp,
    input  logic       [NUM_OUTER_UNITS-1:0] writeback_valid,
    output logic       [NUM_OUTER_UNITS-1:0] writeback_ready,
    input  writeback_t [NUM_OUTER_UNITS-1:0] writeback_record,

    // completion
    output logic  done_valid,
    output done_t done,

    // memory side of the load-store unit
    output logic          mem_request_valid,
    input  logic          mem_request_ready,
    output mem_request_t  mem_request,
    input  logic          mem_response_valid,
    output logic          mem_response_ready,
    input  mem_response_t mem_response,

    // issue-stage registers
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [CSR_ADDR_W-1:0] apb_paddr,
    input  logic [          31:0] apb_pwdata,
    output logic [          31:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,
    output logic                  irq,

    // load-store unit registers
    input  logic                  lsu_apb_psel,
    input  logic                  lsu_apb_penable,
    input  logic                  lsu_apb_pwrite,
    input  logic [CSR_ADDR_W-1:0] lsu_apb_paddr,
    input  logic [          31:0] lsu_apb_pwdata,
    output logic [          31:0] lsu_apb_prdata,
    output logic                  lsu_apb_pready,
    output logic                  lsu_apb_pslverr,
    output logic                  lsu_irq
);

  // issue-stage units, the LSU on the top index
  logic [NUM_EXEC_UNITS-1:0] issue_unit_dispatch_valid;
  logic [NUM_EXEC_UNITS-1:0] unit_issue_dispatch_ready;
  dispatch_t [NUM_EXEC_UNITS-1:0] issue_unit_dispatch_subwarp;
  logic [NUM_EXEC_UNITS-1:0] unit_issue_writeback_valid;
  logic [NUM_EXEC_UNITS-1:0] issue_unit_writeback_ready;
  writeback_t [NUM_EXEC_UNITS-1:0] unit_issue_writeback_record;
  logic lsu_issue_dispatch_ready;
  logic lsu_issue_writeback_valid;
  writeback_t lsu_issue_writeback_record;

  assign dispatch_valid = issue_unit_dispatch_valid[NUM_OUTER_UNITS-1:0];
  assign dispatch_subwarp = issue_unit_dispatch_subwarp[NUM_OUTER_UNITS-1:0];
  assign writeback_ready = issue_unit_writeback_ready[NUM_OUTER_UNITS-1:0];
  assign unit_issue_dispatch_ready = {lsu_issue_dispatch_ready, dispatch_ready};
  assign unit_issue_writeback_valid = {lsu_issue_writeback_valid, writeback_valid};
  assign unit_issue_writeback_record = {lsu_issue_writeback_record, writeback_record};

  gzws_top #(
      .NUM_WARPS        (NUM_WARPS),
      .WARP_WIDTH       (WARP_WIDTH),
      .NUM_LANES        (NUM_LANES),
      .NUM_BANKS        (NUM_BANKS),
      .NUM_COLLECTORS   (NUM_COLLECTORS),
      .NUM_REGS         (NUM_REGS),
      .STACK_DEPTH      (STACK_DEPTH),
      .GROUP_SIZE       (GROUP_SIZE),
      .VARIANT          (VARIANT),
      .GROUP_WAIT_LIMIT (GROUP_WAIT_LIMIT),
      .CREDIT_WAIT_LIMIT(CREDIT_WAIT_LIMIT)
  ) issue (
      .clk(clk),
      .rst_n(rst_n),
      .fetch_instr_valid(fetch_instr_valid),
      .fetch_instr(fetch_instr),
      .fetch_ctrl_valid(fetch_ctrl_valid),
      .fetch_ctrl(fetch_ctrl),
      .fetch_credit_valid(fetch_credit_valid),
      .fetch_credit_warp(fetch_credit_warp),
      .launch_valid(launch_valid),
      .launch_ready(launch_ready),
      .launch_beat(launch_beat),
      .dispatch_valid(issue_unit_dispatch_valid),
      .dispatch_ready(unit_issue_dispatch_ready),
      .dispatch_subwarp(issue_unit_dispatch_subwarp),
      .writeback_valid(unit_issue_writeback_valid),
      .writeback_ready(issue_unit_writeback_ready),
      .writeback_record(unit_issue_writeback_record),
      .done_valid(done_valid),
      .done(done),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq)
  );

  gzws_lsu #(
      .NUM_WARPS      (NUM_WARPS),
      .WARP_WIDTH     (WARP_WIDTH),
      .NUM_LANES      (NUM_LANES),
      .NUM_REGS       (NUM_REGS),
      .L1_SETS        (L1_SETS),
      .L1_WAYS        (L1_WAYS),
      .NUM_MSHRS      (NUM_MSHRS),
      .MSHR_TARGETS   (MSHR_TARGETS),
      .NUM_SLOTS      (NUM_SLOTS),
      .MEM_QUEUE_DEPTH(MEM_QUEUE_DEPTH)
  ) lsu (
      .clk(clk),
      .rst_n(rst_n),
      .dispatch_valid(issue_unit_dispatch_valid[NUM_OUTER_UNITS]),
      .dispatch_ready(lsu_issue_dispatch_ready),
      .dispatch_subwarp(issue_unit_dispatch_subwarp[NUM_OUTER_UNITS]),
      .writeback_valid(lsu_issue_writeback_valid),
      .writeback_ready(issue_unit_writeback_ready[NUM_OUTER_UNITS]),
      .writeback_record(lsu_issue_writeback_record),
      .mem_request_valid(mem_request_valid),
      .mem_request_ready(mem_request_ready),
      .mem_request(mem_request),
      .mem_response_valid(mem_response_valid),
      .mem_response_ready(mem_response_ready),
      .mem_response(mem_response),
      .apb_psel(lsu_apb_psel),
      .apb_penable(lsu_apb_penable),
      .apb_pwrite(lsu_apb_pwrite),
      .apb_paddr(lsu_apb_paddr),
      .apb_pwdata(lsu_apb_pwdata),
      .apb_prdata(lsu_apb_prdata),
      .apb_pready(lsu_apb_pready),
      .apb_pslverr(lsu_apb_pslverr),
      .irq(lsu_irq)
  );

endmodule
