module gzws_reconv_checker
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
    // ports follow the bound unit, only some fields of each record are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        sched_issue_valid_s1,
    input issue_t                                      sched_issue_s1,
    input logic                                        writeback_reconv_branch_valid,
    input branch_record_t                              writeback_reconv_branch,
    input logic           [NUM_WARPS-1:0]              scoreboard_warp_drained,
    input logic                                        launch_warp_start_valid,
    input warp_start_t                                 launch_warp_start,
    input logic           [NUM_WARPS-1:0]              reconv_sched_ready,
    input logic                                        reconv_ibuf_ctrl_valid,
    input fetch_ctrl_t                                 reconv_ibuf_ctrl,
    input logic                                        done_valid,
    input done_t                                       done,
    input logic                                        reconv_csr_trap_valid,
    input trap_t                                       reconv_csr_trap,
    input logic           [NUM_WARPS-1:0]              reconv_warp_live,
    input logic           [NUM_WARPS-1:0]              reconv_sched_barrier_wait,
    input logic           [NUM_WARPS-1:0][STATE_W-1:0] state_q,
    input logic           [NUM_WARPS-1:0][  TOP_W-1:0] top_q,
    input count_t         [NUM_WARPS-1:0]              remaining_q,
    input logic           [NUM_WARPS-1:0]              done_grant,
    input logic                                        merge_valid_q,
    input warp_t                                       merge_warp_q,
    input logic           [NUM_WARPS-1:0]              ibuf_head_valid,
    input instr_t         [NUM_WARPS-1:0]              ibuf_head_instr,
    input mask_t                                       taken_q                      [NUM_WARPS],
    input logic           [NUM_WARPS-1:0]              barrier_release,
    input warp_t          [NUM_WARPS-1:0]              workgroup_q,
    input logic           [NUM_WARPS-1:0]              ram_grant,
    input logic           [NUM_WARPS-1:0]              ram_request_write,
    input logic                                        pop_return_valid,
    input warp_t                                       pop_return_warp
    /* verilator lint_on UNUSEDSIGNAL */
);

  // encodings of the unit's warp states
  localparam logic [STATE_W-1:0] StateIdle = 4'd0;
  localparam logic [STATE_W-1:0] StateRun = 4'd1;
  localparam logic [STATE_W-1:0] StateBranch = 4'd2;
  localparam logic [STATE_W-1:0] StateResolve = 4'd3;
  localparam logic [STATE_W-1:0] StateFetch = 4'd8;
  localparam logic [STATE_W-1:0] StateBarrier = 4'd9;
  localparam logic [STATE_W-1:0] StateStop = 4'd10;

  typedef struct packed {
    pc_t                rpc;
    mask_t              active;
    logic [DEPTH_W-1:0] depth;
  } top_view_t;
  /* verilator lint_off UNUSEDSIGNAL */

  top_view_t                 issue_top;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [NUM_WARPS-1:0] started_q;
  logic      [NUM_WARPS-1:0] trap_reported_q;

  // one completion and at most one trap per start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
      trap_reported_q <= '0;
    end else begin
      if (done_valid) begin
        started_q[done.warp] <= 1'b0;
      end
      if (reconv_csr_trap_valid) begin
        trap_reported_q[reconv_csr_trap.warp] <= 1'b1;
      end
      if (launch_warp_start_valid) begin
        started_q[launch_warp_start.warp] <= 1'b1;
        trap_reported_q[launch_warp_start.warp] <= 1'b0;
      end
    end
  end

  done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> started_q[done.warp]);

  trap_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      reconv_csr_trap_valid |-> !trap_reported_q[reconv_csr_trap.warp]);

  ctrl_from_pending_warp :
  assert property (@(posedge clk) disable iff (!rst_n)
      reconv_ibuf_ctrl_valid |->
      state_q[reconv_ibuf_ctrl.warp] inside {StateFetch, StateStop});

  // branch records
  merge_only_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      writeback_reconv_branch_valid |->
      state_q[writeback_reconv_branch.warp] == StateBranch &&
      remaining_q[writeback_reconv_branch.warp] != '0);

  merge_stage_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_valid_q |-> state_q[merge_warp_q] == StateBranch);

  // issue
  issue_to_running_warp :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_issue_valid_s1 |-> state_q[sched_issue_s1.warp] == StateRun);

  assign issue_top = top_view_t'(top_q[sched_issue_s1.warp]);

  issue_mask_is_top :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_issue_valid_s1 |->
      sched_issue_s1.mask == issue_top.active);

  branch_has_records :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_issue_valid_s1 && sched_issue_s1.instr.unit == UNIT_ALU && sched_issue_s1.instr.branch
      |-> sched_issue_s1.count != '0);

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp
    top_view_t top;

    assign top = top_view_t'(top_q[w]);

    depth_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        state_q[w] != StateIdle |->
        top.depth >= DEPTH_W'(1) && top.depth <= DEPTH_W'(STACK_DEPTH));

    base_has_no_rpc :
    assert property (@(posedge clk) disable iff (!rst_n)
        state_q[w] != StateIdle && top.depth == DEPTH_W'(1) |-> top.rpc == PC_NONE);

    ready_when_running :
    assert property (@(posedge clk) disable iff (!rst_n)
        reconv_sched_ready[w] |-> reconv_warp_live[w] && state_q[w] == StateRun &&
        top.active != '0);

    barrier_wait_is_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        reconv_sched_barrier_wait[w] == (state_q[w] == StateBarrier));

    complete_after_drain :
    assert property (@(posedge clk) disable iff (!rst_n)
        done_grant[w] |-> scoreboard_warp_drained[w]);

    live_until_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        reconv_warp_live[w] == (state_q[w] != StateIdle));
  end

  // stack reads return three cycles after their grant
  localparam int STACK_READ_STAGES = 3;

  logic                          stack_read_grant;
  warp_t                         stack_read_warp;
  logic  [STACK_READ_STAGES-1:0] stack_read_q;
  warp_t [STACK_READ_STAGES-1:0] stack_read_warp_q;

  always_comb begin
    stack_read_grant = 1'b0;
    stack_read_warp  = '0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (ram_grant[w] && !ram_request_write[w]) begin
        stack_read_grant = 1'b1;
        stack_read_warp  = warp_t'(w);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stack_read_q      <= '0;
      stack_read_warp_q <= '0;
    end else begin
      stack_read_q      <= {stack_read_q[STACK_READ_STAGES-2:0], stack_read_grant};
      stack_read_warp_q <= {stack_read_warp_q[STACK_READ_STAGES-2:0], stack_read_warp};
    end
  end

  stack_read_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_return_valid == stack_read_q[STACK_READ_STAGES-1] &&
      (!pop_return_valid || pop_return_warp == stack_read_warp_q[STACK_READ_STAGES-1]));

  // completed warps per workgroup, as the barrier counts them
  logic [NUM_WARPS-1:0][WG_SIZE_W-1:0] group_size_q;
  logic [NUM_WARPS-1:0][WG_SIZE_W-1:0] group_completed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_size_q <= '0;
      group_completed_q <= '0;
    end else begin
      if (launch_warp_start_valid) begin
        group_size_q[launch_warp_start.workgroup] <= launch_warp_start.workgroup_size;
      end
      for (int w = 0; w < NUM_WARPS; w++) begin
        if (done_grant[w]) begin
          group_completed_q[workgroup_q[w]] <=
              (group_completed_q[workgroup_q[w]] + 1'b1 == group_size_q[workgroup_q[w]]) ? '0 :
              group_completed_q[workgroup_q[w]] + 1'b1;
        end
      end
    end
  end

  // test plan cover points
  logic stack_full;
  logic uniform_taken;
  logic pop_deferred;
  logic release_with_exited;

  always_comb begin
    stack_full = 1'b0;
    uniform_taken = 1'b0;
    pop_deferred = 1'b0;
    release_with_exited = 1'b0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      top_view_t top;
      top = top_view_t'(top_q[w]);
      if (state_q[w] != StateIdle && top.depth == DEPTH_W'(STACK_DEPTH)) begin
        stack_full = 1'b1;
      end
      if (state_q[w] == StateResolve && top.active != '0 &&
          (taken_q[w] & top.active) == top.active) begin
        uniform_taken = 1'b1;
      end
      if (state_q[w] inside {StateBranch, StateResolve} && ibuf_head_valid[w] &&
          ibuf_head_instr[w].pc == top.rpc && top.depth != DEPTH_W'(1)) begin
        pop_deferred = 1'b1;
      end
      if (barrier_release[w] && group_completed_q[workgroup_q[w]] != '0) begin
        release_with_exited = 1'b1;
      end
    end
  end

  c_stack_full :
  cover property (@(posedge clk) disable iff (!rst_n) stack_full);

  c_overflow_trap :
  cover property (@(posedge clk) disable iff (!rst_n)
      reconv_csr_trap_valid && reconv_csr_trap.cause == TRAP_STACK_OVERFLOW);

  c_uniform_taken :
  cover property (@(posedge clk) disable iff (!rst_n) uniform_taken);

  c_pop_deferred :
  cover property (@(posedge clk) disable iff (!rst_n) pop_deferred);

  c_barrier_counts_exited :
  cover property (@(posedge clk) disable iff (!rst_n) release_with_exited);

  c_barrier_wait_undrained :
  cover property (@(posedge clk) disable iff (!rst_n)
      (reconv_sched_barrier_wait & ~scoreboard_warp_drained) != '0);

endmodule

bind gzws_reconv gzws_reconv_checker #(
    .NUM_WARPS  (NUM_WARPS),
    .WARP_WIDTH (WARP_WIDTH),
    .NUM_LANES  (NUM_LANES),
    .NUM_REGS   (NUM_REGS),
    .STACK_DEPTH(STACK_DEPTH),
    .DEPTH_W    (DEPTH_W)
) u_reconv_checker (.*);
