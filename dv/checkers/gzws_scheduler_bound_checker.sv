`ifndef GZWS_RETURN_BOUND
`define GZWS_RETURN_BOUND 0
`endif
`ifndef GZWS_POP_BOUND
`define GZWS_POP_BOUND 0
`endif

/* verilator lint_off SYNCASYNCNET */
module gzws_scheduler_bound_checker
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_REGS,
    parameter int GROUP_WAIT_LIMIT,
    parameter int CREDIT_WAIT_LIMIT,
    parameter int CREDIT_W,
    parameter int QUEUE_COUNT_W,
    // Environment bounds B and Q of the proof. Zero selects the gaps measured during each wait,
    // which is how simulation runs, because the unit and former models set no fixed bound.
    parameter int RETURN_BOUND = `GZWS_RETURN_BOUND,
    parameter int POP_BOUND = `GZWS_POP_BOUND,
    `include "gzws_types.svh"
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic        [     NUM_WARPS-1:0]                  ibuf_head_valid,
    input logic        [     NUM_WARPS-1:0]                  reconv_sched_ready,
    input logic        [     NUM_WARPS-1:0]                  reconv_warp_live,
    input logic        [     NUM_WARPS-1:0]                  scoreboard_sched_pass,
    input logic        [     NUM_WARPS-1:0]                  head_exec,
    input logic        [     NUM_WARPS-1:0][EXEC_UNIT_W-1:0] head_unit,
    input logic        [NUM_EXEC_UNITS-1:0]                  writeback_sched_credit_return,
    input logic                                              former_sched_queue_pop,
    input logic                                              sched_ibuf_pop_valid_s0,
    input warp_t                                             sched_ibuf_pop_warp_s0,
    input logic        [NUM_EXEC_UNITS-1:0][   CREDIT_W-1:0] credits_q,
    input logic        [ QUEUE_COUNT_W-1:0]                  queue_count_q,
    input logic                                              launch_warp_start_valid,
    // only the warp of a launch is used
    /* verilator lint_off UNUSEDSIGNAL */
    input warp_start_t                                       launch_warp_start
    /* verilator lint_on UNUSEDSIGNAL */
);

  // The longest wait of a ready warp, summed over its phases: eligibility, time outside the
  // priority set, time in the set before it starves, the reservations of older starving warps
  // of its unit and its own reservation.
  function automatic int wait_bound(int return_gap, int pop_gap);
    int pick_round;
    int reservation;
    pick_round  = (NUM_WARPS + 1) * (pop_gap + 1);
    reservation = ROWS * return_gap + pick_round;
    return 2 + GROUP_WAIT_LIMIT + CREDIT_WAIT_LIMIT + (CREDIT_WAIT_LIMIT + 1) * pick_round +
        (NUM_WARPS - 1) * (reservation + 3) + 2 + reservation;
  endfunction

  localparam int GAP_W = (RETURN_BOUND > 0 && POP_BOUND > 0) ? $clog2(
      (RETURN_BOUND > POP_BOUND ? RETURN_BOUND : POP_BOUND) + 1
  ) : 16;

  logic [NUM_EXEC_UNITS-1:0][GAP_W-1:0] return_gap_q;
  logic [GAP_W-1:0] pop_gap_q;
  logic [NUM_WARPS-1:0] ready;
  logic [NUM_WARPS-1:0] picked;
  logic [NUM_WARPS-1:0] restart;
  logic [NUM_WARPS-1:0] wait_bound_ok;

  // cycles a unit holds charged credits without a return, and the queue stays full without a pop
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
        end else if (return_gap_q[unit] != '1) begin
          return_gap_q[unit] <= return_gap_q[unit] + 1'b1;
        end
      end
      if (queue_count_q != QUEUE_COUNT_W'(FORMER_QUEUE_DEPTH) || former_sched_queue_pop) begin
        pop_gap_q <= '0;
      end else if (pop_gap_q != '1) begin
        pop_gap_q <= pop_gap_q + 1'b1;
      end
    end
  end

  // cycles each warp has been ready without a pick
  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      ready[warp] = ibuf_head_valid[warp] && reconv_sched_ready[warp] && reconv_warp_live[warp] &&
          scoreboard_sched_pass[warp];
      picked[warp] = sched_ibuf_pop_valid_s0 && sched_ibuf_pop_warp_s0 == warp_t'(warp);
      restart[warp] = !ready[warp] || picked[warp] ||
          (launch_warp_start_valid && launch_warp_start.warp == warp_t'(warp));
    end
  end

`ifdef FORMAL
  localparam int FIXED_BOUND = wait_bound(RETURN_BOUND, POP_BOUND);
  localparam int WAIT_W = $clog2(FIXED_BOUND + 2);

  logic [NUM_WARPS-1:0][WAIT_W-1:0] wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        if (restart[warp]) begin
          wait_q[warp] <= '0;
        end else if (wait_q[warp] != '1) begin
          wait_q[warp] <= wait_q[warp] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      wait_bound_ok[warp] = !(ready[warp] && int'(wait_q[warp]) > FIXED_BOUND);
    end
  end
`else
  int unsigned return_gap_now[NUM_WARPS];
  int unsigned pop_gap_now[NUM_WARPS];
  int unsigned return_gap_seen[NUM_WARPS];
  int unsigned pop_gap_seen[NUM_WARPS];
  int unsigned waited[NUM_WARPS];
  int unsigned bound_now[NUM_WARPS];
  int unsigned longest_wait;
  int unsigned longest_wait_bound;
  int longest_wait_warp;
  longint longest_wait_cycle;
  int unsigned closest_wait;
  int unsigned closest_bound;
  longint cycle;

  // The bound of each wait is taken with the widest gaps seen during it. The return gap is that
  // of the warp's own unit, the only unit whose reservations it waits on.
  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      return_gap_now[warp] = head_exec[warp] ? int'(return_gap_q[head_unit[warp]]) + 1 : 0;
      pop_gap_now[warp] = int'(pop_gap_q) + 1;
      if (return_gap_now[warp] < return_gap_seen[warp])
        return_gap_now[warp] = return_gap_seen[warp];
      if (pop_gap_now[warp] < pop_gap_seen[warp]) pop_gap_now[warp] = pop_gap_seen[warp];
      bound_now[warp] = wait_bound(
        RETURN_BOUND > 0 ? RETURN_BOUND : return_gap_now[warp],
        POP_BOUND > 0 ? POP_BOUND : pop_gap_now[warp]
      );
      wait_bound_ok[warp] = !(ready[warp] && waited[warp] > bound_now[warp]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_gap_seen <= '{default: 0};
      pop_gap_seen <= '{default: 0};
      waited <= '{default: 0};
    end else begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        if (restart[warp]) begin
          return_gap_seen[warp] <= 0;
          pop_gap_seen[warp] <= 0;
          waited[warp] <= 0;
        end else begin
          return_gap_seen[warp] <= return_gap_now[warp];
          pop_gap_seen[warp] <= pop_gap_now[warp];
          waited[warp] <= waited[warp] + 1;
        end
      end
    end
  end

  initial begin
    longest_wait = 0;
    longest_wait_bound = 0;
    longest_wait_warp = -1;
    longest_wait_cycle = -1;
    closest_wait = 0;
    closest_bound = 0;
    cycle = 0;
    gzws_run_end_pkg::parties++;
  end

  // longest wait, and the wait closest to its own bound
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        if (picked[warp] && ready[warp]) begin
          if (waited[warp] > longest_wait) begin
            longest_wait = waited[warp];
            longest_wait_bound = bound_now[warp];
            longest_wait_warp = warp;
            longest_wait_cycle = cycle;
          end
          if (closest_bound == 0 ||
              longint'(waited[warp]) * closest_bound > longint'(closest_wait) * bound_now[warp]) begin
            closest_wait  = waited[warp];
            closest_bound = bound_now[warp];
          end
        end
      end
    end
  end

  final begin
    if (longest_wait_warp >= 0)
      $display(
          "FIGURE sched_wait=%0d bound=%0d %0s (warp %0d picked at clock %0d, the bound taken with the widest credit return and queue pop gaps seen during that wait; closest to its own bound: %0d of %0d)",
          longest_wait,
          longest_wait_bound,
          longest_wait <= longest_wait_bound ? "MET" : "MISSED",
          longest_wait_warp,
          longest_wait_cycle,
          closest_wait,
          closest_bound
      );
    gzws_run_end_pkg::close();
  end

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) &wait_bound_ok)
  else $error("a ready warp waited past the scheduler's wait bound");
`endif

endmodule
/* verilator lint_on SYNCASYNCNET */

bind gzws_scheduler gzws_scheduler_bound_checker #(
    .NUM_WARPS        (NUM_WARPS),
    .WARP_WIDTH       (WARP_WIDTH),
    .NUM_LANES        (NUM_LANES),
    .NUM_REGS         (NUM_REGS),
    .GROUP_WAIT_LIMIT (GROUP_WAIT_LIMIT),
    .CREDIT_WAIT_LIMIT(CREDIT_WAIT_LIMIT),
    .CREDIT_W         (CREDIT_W),
    .QUEUE_COUNT_W    (QUEUE_COUNT_W)
) u_scheduler_bound_checker (.*);
