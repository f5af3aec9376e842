module gzws_reconv_mask_checker
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_REGS,
    parameter int STACK_DEPTH,
    parameter int DEPTH_W,
    localparam int STATE_W = 4,
    localparam int TOP_W = PC_W + WARP_WIDTH + DEPTH_W,
    `include "gzws_types.svh"
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     sched_issue_valid_s1,
    // only the warp and the instruction class are used
    /* verilator lint_off UNUSEDSIGNAL */
    input issue_t                                   sched_issue_s1,
    input logic                                     launch_warp_start_valid,
    input warp_start_t                              launch_warp_start,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [NUM_WARPS-1:0][STATE_W-1:0] state_q,
    input logic        [NUM_WARPS-1:0][  TOP_W-1:0] top_q
);

  localparam logic [STATE_W-1:0] StateIdle = 4'd0;
  localparam logic [STATE_W-1:0] StateRun = 4'd1;
  localparam logic [STATE_W-1:0] StateWriteReconv = 4'd4;

  typedef struct packed {
    pc_t                rpc;
    mask_t              active;
    logic [DEPTH_W-1:0] depth;
  } top_view_t;

  // per warp and stack level, the mask recorded when the level became a reconvergence entry
  logic      [NUM_WARPS-1:0][STACK_DEPTH:1] diverged_q;
  logic      [NUM_WARPS-1:0][STACK_DEPTH:1] armed_q;
  mask_t                                    diverged_mask_q     [NUM_WARPS] [1:STACK_DEPTH];
  mask_t                                    exited_q            [NUM_WARPS];
  logic      [NUM_WARPS-1:0]                entered_q;
  /* verilator lint_off UNUSEDSIGNAL */
  top_view_t [NUM_WARPS-1:0]                top;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [NUM_WARPS-1:0]                diverge;
  logic      [NUM_WARPS-1:0]                exit_issue;

  logic      [NUM_WARPS-1:0][STACK_DEPTH:1] mask_reconverged_ok;
  logic      [NUM_WARPS-1:0]                mask_exited_ok;

  assign top = top_q;

  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      diverge[warp] = state_q[warp] == StateWriteReconv && !entered_q[warp];
      exit_issue[warp] = sched_issue_valid_s1 && sched_issue_s1.warp == warp_t'(warp) &&
          state_q[warp] == StateRun && sched_issue_s1.instr.unit == UNIT_CTRL &&
          sched_issue_s1.instr.opcode == CTRL_EXIT;
    end
  end

  // levels and exits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diverged_q <= '0;
      armed_q    <= '0;
      entered_q  <= '0;
    end else begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        entered_q[warp] <= state_q[warp] == StateWriteReconv;
        for (int level = 1; level <= STACK_DEPTH; level++) begin
          if (state_q[warp] == StateIdle) begin
            diverged_q[warp][level] <= 1'b0;
            armed_q[warp][level] <= 1'b0;
          end else if (diverge[warp] && top[warp].depth == DEPTH_W'(level)) begin
            diverged_q[warp][level] <= 1'b1;
            armed_q[warp][level] <= 1'b0;
          end else if (diverged_q[warp][level] && top[warp].depth > DEPTH_W'(level)) begin
            armed_q[warp][level] <= 1'b1;
          end else if (armed_q[warp][level] && top[warp].depth <= DEPTH_W'(level)) begin
            diverged_q[warp][level] <= 1'b0;
            armed_q[warp][level] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      if (launch_warp_start_valid && launch_warp_start.warp == warp_t'(warp)) begin
        exited_q[warp] <= '0;
      end else if (exit_issue[warp]) begin
        exited_q[warp] <= exited_q[warp] | top[warp].active;
      end
      for (int level = 1; level <= STACK_DEPTH; level++) begin
        if (diverge[warp] && top[warp].depth == DEPTH_W'(level)) begin
          diverged_mask_q[warp][level] <= top[warp].active;
        end
      end
    end
  end

  // back at a level, the mask is the diverged one less the threads that exited since
  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      mask_exited_ok[warp] = state_q[warp] == StateIdle || (top[warp].active & exited_q[warp]) == '0;
      for (int level = 1; level <= STACK_DEPTH; level++) begin
        mask_reconverged_ok[warp][level] = !(armed_q[warp][level] &&
            top[warp].depth <= DEPTH_W'(level)) || (top[warp].depth == DEPTH_W'(level) &&
            top[warp].active == (diverged_mask_q[warp][level] & ~exited_q[warp]));
      end
    end
  end

`ifndef FORMAL
  /* verilator lint_off SYNCASYNCNET */
  a_mask_reconverged :
  assert property (@(posedge clk) disable iff (!rst_n) &mask_reconverged_ok);

  a_mask_exited :
  assert property (@(posedge clk) disable iff (!rst_n) &mask_exited_ok);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

bind gzws_reconv gzws_reconv_mask_checker #(
    .NUM_WARPS  (NUM_WARPS),
    .WARP_WIDTH (WARP_WIDTH),
    .NUM_LANES  (NUM_LANES),
    .NUM_REGS   (NUM_REGS),
    .STACK_DEPTH(STACK_DEPTH),
    .DEPTH_W    (DEPTH_W)
) u_reconv_mask_checker (.*);
