module gzws_two_builds
  import gzws_pkg::*;
#(
    // the ports of both instances share the record types of build R's sizes
    localparam int NUM_WARPS  = BUILD_R.num_warps,
    localparam int WARP_WIDTH = BUILD_R.warp_width,
    localparam int NUM_LANES  = BUILD_R.num_lanes,
    localparam int NUM_REGS   = BUILD_R.num_regs,
    `include "gzws_types.svh"
) (
    input logic clk,
    input logic rst_n,

    // fetch
    input  logic         [1:0] fetch_instr_valid,
    input  fetch_instr_t [1:0] fetch_instr,
    output logic         [1:0] fetch_ctrl_valid,
    output fetch_ctrl_t  [1:0] fetch_ctrl,
    output logic         [1:0] fetch_credit_valid,
    output warp_t        [1:0] fetch_credit_warp,

    // launch
    input  logic         [1:0] launch_valid,
    output logic         [1:0] launch_ready,
    input  launch_beat_t [1:0] launch_beat,

    // dispatch and writeback
    output logic       [1:0][NUM_EXEC_UNITS-1:0] dispatch_valid,
    input  logic       [1:0][NUM_EXEC_UNITS-1:0] dispatch_ready,
    output dispatch_t  [1:0][NUM_EXEC_UNITS-1:0] dispatch_subwarp,
    input  logic       [1:0][NUM_EXEC_UNITS-1:0] writeback_valid,
    output logic       [1:0][NUM_EXEC_UNITS-1:0] writeback_ready,
    input  writeback_t [1:0][NUM_EXEC_UNITS-1:0] writeback_record,

    // completion
    output logic  [1:0] done_valid,
    output done_t [1:0] done,

    // registers
    input  logic [1:0]                 apb_psel,
    input  logic [1:0]                 apb_penable,
    input  logic [1:0]                 apb_pwrite,
    input  logic [1:0][CSR_ADDR_W-1:0] apb_paddr,
    input  logic [1:0][          31:0] apb_pwdata,
    output logic [1:0][          31:0] apb_prdata,
    output logic [1:0]                 apb_pready,
    output logic [1:0]                 apb_pslverr,
    output logic [1:0]                 irq
);

  // index 0 is build R, index 1 build C
  localparam build_config_t BUILD_SETS[2] = '{BUILD_R, BUILD_C};

  for (genvar build = 0; build < 2; build++) begin : g_build
    if (BUILD_SETS[build].num_warps != NUM_WARPS || BUILD_SETS[build].warp_width != WARP_WIDTH ||
        BUILD_SETS[build].num_lanes != NUM_LANES || BUILD_SETS[build].num_regs != NUM_REGS)
    begin : g_record_mismatch
      $error("the shipped builds differ in the sizes of the port records");
    end

    gzws_top #(
        .NUM_WARPS        (BUILD_SETS[build].num_warps),
        .WARP_WIDTH       (BUILD_SETS[build].warp_width),
        .NUM_LANES        (BUILD_SETS[build].num_lanes),
        .NUM_BANKS        (BUILD_SETS[build].num_banks),
        .NUM_COLLECTORS   (BUILD_SETS[build].num_collectors),
        .NUM_REGS         (BUILD_SETS[build].num_regs),
        .STACK_DEPTH      (BUILD_SETS[build].stack_depth),
        .GROUP_SIZE       (BUILD_SETS[build].group_size),
        .VARIANT          (BUILD_SETS[build].variant),
        .GROUP_WAIT_LIMIT (BUILD_SETS[build].group_wait_limit),
        .CREDIT_WAIT_LIMIT(BUILD_SETS[build].credit_wait_limit)
    ) top (
        .clk(clk),
        .rst_n(rst_n),
        .fetch_instr_valid(fetch_instr_valid[build]),
        .fetch_instr(fetch_instr[build]),
        .fetch_ctrl_valid(fetch_ctrl_valid[build]),
        .fetch_ctrl(fetch_ctrl[build]),
        .fetch_credit_valid(fetch_credit_valid[build]),
        .fetch_credit_warp(fetch_credit_warp[build]),
        .launch_valid(launch_valid[build]),
        .launch_ready(launch_ready[build]),
        .launch_beat(launch_beat[build]),
        .dispatch_valid(dispatch_valid[build]),
        .dispatch_ready(dispatch_ready[build]),
        .dispatch_subwarp(dispatch_subwarp[build]),
        .writeback_valid(writeback_valid[build]),
        .writeback_ready(writeback_ready[build]),
        .writeback_record(writeback_record[build]),
        .done_valid(done_valid[build]),
        .done(done[build]),
        .apb_psel(apb_psel[build]),
        .apb_penable(apb_penable[build]),
        .apb_pwrite(apb_pwrite[build]),
        .apb_paddr(apb_paddr[build]),
        .apb_pwdata(apb_pwdata[build]),
        .apb_prdata(apb_prdata[build]),
        .apb_pready(apb_pready[build]),
        .apb_pslverr(apb_pslverr[build]),
        .irq(irq[build])
    );
  end

endmodule
