module gzws_scheduler_bound_checker
  import gzws_pkg::*;
#(
    parameter int CREDIT_W = 8,
    parameter int QUEUE_COUNT_W = 3,
    localparam int RETURN_GAP = 4,
    localparam int POP_GAP = 4,
    localparam int WAIT_BOUND = 2 * GROUP_WAIT_LIMIT + CREDIT_WAIT_LIMIT +
        NUM_WARPS * (RETURN_GAP + POP_GAP),
    localparam int WAIT_W = $clog2(WAIT_BOUND + 1),
    localparam int GAP_W = $clog2(RETURN_GAP + POP_GAP + 1)
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic        [     NUM_WARPS-1:0]               ibuf_head_valid,
    input logic        [     NUM_WARPS-1:0]               reconv_sched_ready,
    input logic        [     NUM_WARPS-1:0]               reconv_warp_live,
    input logic        [     NUM_WARPS-1:0]               scoreboard_sched_pass,
    input logic        [NUM_EXEC_UNITS-1:0]               writeback_sched_credit_return,
    input logic                                           former_sched_queue_pop,
    input logic                                           sched_ibuf_pop_valid_s0,
    input warp_t                                          sched_ibuf_pop_warp_s0,
    input logic        [NUM_EXEC_UNITS-1:0][CREDIT_W-1:0] credits_q,
    input logic        [ QUEUE_COUNT_W-1:0]               queue_count_q,
    input logic                                           launch_warp_start_valid,
    // only the warp of a launch is used
    /* verilator lint_off UNUSEDSIGNAL */
    input warp_start_t                                    launch_warp_start
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [NUM_EXEC_UNITS-1:0][GAP_W-1:0] return_gap_q;
  logic [GAP_W-1:0] pop_gap_q;
  logic env_slow;
  logic [NUM_WARPS-1:0] ready;
  logic [NUM_WARPS-1:0] picked;
  logic [NUM_WARPS-1:0][WAIT_W-1:0] wait_q;
  logic [NUM_WARPS-1:0] kept_q;
  logic [NUM_WARPS-1:0] wait_bound_ok;

  // cycles a unit holds charged credits without returning one, and a full queue without a pop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_gap_q <= '0;
      pop_gap_q <= '0;
    end else begin
      for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
        if (credits_q[unit] == CREDIT_W'(unit_credits(
                unit
            )) || writeback_sched_credit_return[unit]) begin
          return_gap_q[unit] <= '0;
        end else if (return_gap_q[unit] != GAP_W'(RETURN_GAP)) begin
          return_gap_q[unit] <= return_gap_q[unit] + 1'b1;
        end
      end
      if (queue_count_q == '0 || former_sched_queue_pop) begin
        pop_gap_q <= '0;
      end else if (pop_gap_q != GAP_W'(POP_GAP)) begin
        pop_gap_q <= pop_gap_q + 1'b1;
      end
    end
  end

  always_comb begin
    env_slow = pop_gap_q == GAP_W'(POP_GAP);
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      if (return_gap_q[unit] == GAP_W'(RETURN_GAP)) begin
        env_slow = 1'b1;
      end
    end
  end

  // cycles each warp has been ready without a pick
  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      ready[warp] = ibuf_head_valid[warp] && reconv_sched_ready[warp] && reconv_warp_live[warp] &&
          scoreboard_sched_pass[warp];
      picked[warp] = sched_ibuf_pop_valid_s0 && sched_ibuf_pop_warp_s0 == warp_t'(warp);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
      kept_q <= '0;
    end else begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        if (!ready[warp] || picked[warp] ||
            (launch_warp_start_valid && launch_warp_start.warp == warp_t'(warp))) begin
          wait_q[warp] <= '0;
          kept_q[warp] <= 1'b0;
        end else begin
          if (wait_q[warp] != WAIT_W'(WAIT_BOUND)) begin
            wait_q[warp] <= wait_q[warp] + 1'b1;
          end
          kept_q[warp] <= (kept_q[warp] || wait_q[warp] == '0) && !env_slow;
        end
      end
    end
  end

  // a warp kept ready, with credits and queue entries coming back in time, is picked in time
  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      wait_bound_ok[warp] = !(ready[warp] && kept_q[warp] && wait_q[warp] >= WAIT_W'(WAIT_BOUND));
    end
  end

`ifndef FORMAL
  /* verilator lint_off SYNCASYNCNET */
  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) &wait_bound_ok);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

bind gzws_scheduler gzws_scheduler_bound_checker #(
    .CREDIT_W     (CREDIT_W),
    .QUEUE_COUNT_W(QUEUE_COUNT_W)
) u_scheduler_bound_checker (.*);
