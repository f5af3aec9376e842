module gzws_scoreboard_checker
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_REGS,
    parameter int OUTSTANDING_W,
    `include "gzws_types.svh"
) (
    input logic clk,
    input logic rst_n,
    // the checker looks at a few fields of each record
    /* verilator lint_off UNUSEDSIGNAL */
    input issue_t sched_issue_s1,
    input logic [NUM_EXEC_UNITS-1:0] writeback_scoreboard_taken_valid,
    input warp_t [NUM_EXEC_UNITS-1:0] writeback_scoreboard_taken_warp,
    input logic [NUM_EXEC_UNITS-1:0] writeback_scoreboard_release_valid,
    input release_t [NUM_EXEC_UNITS-1:0] writeback_scoreboard_release,
    input logic launch_warp_start_valid,
    input warp_start_t launch_warp_start,
    /* verilator lint_on UNUSEDSIGNAL */
    input count_t count_q[NUM_WARPS][NUM_REGS],
    input logic [NUM_REGS-1:0] long_q[NUM_WARPS],
    input logic [NUM_WARPS-1:0][OUTSTANDING_W-1:0] outstanding_q,
    input logic [NUM_WARPS-1:0][OUTSTANDING_W-1:0] owed_q,
    input logic issue_exec_s1,
    input logic issue_write_s1
);

  // assertions are disabled by the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */

  localparam int RELEASE_COUNT_W = $clog2(NUM_EXEC_UNITS + 1);
  localparam int OUTSTANDING_MAX = (1 << OUTSTANDING_W) - 1;

  logic [NUM_WARPS-1:0][RELEASE_COUNT_W-1:0] returned;
  logic [NUM_WARPS-1:0][RELEASE_COUNT_W-1:0] taken;
  logic [NUM_WARPS-1:0]                      count_above_outstanding;
  logic [NUM_WARPS-1:0][    OUTSTANDING_W:0] outstanding_sum;
  logic [NUM_WARPS-1:0]                      warp_state_busy;
  logic                                      long_without_count;
  logic                                      count_above_rows;

  always_comb begin
    long_without_count = 1'b0;
    count_above_rows   = 1'b0;
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      returned[warp] = '0;
      taken[warp] = '0;
      for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
        if (writeback_scoreboard_release_valid[unit] &&
            writeback_scoreboard_release[unit].warp == warp_t'(warp)) begin
          returned[warp] = returned[warp] + 1'b1;
        end
        if (writeback_scoreboard_taken_valid[unit] &&
            writeback_scoreboard_taken_warp[unit] == warp_t'(warp)) begin
          taken[warp] = taken[warp] + 1'b1;
        end
      end
      count_above_outstanding[warp] = 1'b0;
      outstanding_sum[warp] = (OUTSTANDING_W + 1)'(outstanding_q[warp]) +
          ((issue_exec_s1 && sched_issue_s1.warp == warp_t'(warp)) ?
          (OUTSTANDING_W + 1)'(sched_issue_s1.count) : '0);
      warp_state_busy[warp] = long_q[warp] != '0;
      for (int register_index = 0; register_index < NUM_REGS; register_index++) begin
        long_without_count = long_without_count ||
            (long_q[warp][register_index] && count_q[warp][register_index] == '0);
        count_above_rows = count_above_rows || count_q[warp][register_index] > count_t'(ROWS);
        warp_state_busy[warp] = warp_state_busy[warp] || count_q[warp][register_index] != '0;
        count_above_outstanding[warp] = count_above_outstanding[warp] ||
            OUTSTANDING_W'(count_q[warp][register_index]) > outstanding_q[warp];
      end
    end
  end

  // register state invariants
  a_long_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !long_without_count);

  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) !count_above_rows);

  // issue sets only a free destination
  a_issue_destination_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_write_s1 |-> count_q[sched_issue_s1.warp][sched_issue_s1.instr.dst_reg] == '0);

  a_issue_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_exec_s1 |-> sched_issue_s1.count <= count_t'(ROWS));

  for (genvar unit = 0; unit < NUM_EXEC_UNITS; unit++) begin : g_release

    // a release needs a pending write
    a_release_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
      writeback_scoreboard_release_valid[unit] && writeback_scoreboard_release[unit].write |->
        count_q[writeback_scoreboard_release[unit].warp][writeback_scoreboard_release[unit].register_index] != '0);

    // one decrement per register and cycle
    for (genvar other = unit + 1; other < NUM_EXEC_UNITS; other++) begin : g_pair
      a_release_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
        writeback_scoreboard_release_valid[unit] && writeback_scoreboard_release[unit].write &&
        writeback_scoreboard_release_valid[other] && writeback_scoreboard_release[other].write |->
          writeback_scoreboard_release[unit].warp != writeback_scoreboard_release[other].warp ||
          writeback_scoreboard_release[unit].register_index !=
          writeback_scoreboard_release[other].register_index);
    end

  end

  for (genvar warp = 0; warp < NUM_WARPS; warp++) begin : g_warp

    // outstanding count stays in range
    a_outstanding_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      OUTSTANDING_W'(returned[warp]) <= outstanding_q[warp]);

    // records are taken before they retire, so nothing is owed or pending once a warp drains
    a_owed_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      OUTSTANDING_W'(taken[warp]) <= owed_q[warp]);

    a_owed_within_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n) owed_q[warp] <= outstanding_q[warp]);

    a_count_within_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n) !count_above_outstanding[warp]);

    a_drained_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
      outstanding_q[warp] == '0 |-> owed_q[warp] == '0 && !warp_state_busy[warp]);

    a_outstanding_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      outstanding_sum[warp] <= (OUTSTANDING_W + 1)'(OUTSTANDING_MAX));

    // a slot is launched only when idle
    a_launch_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      launch_warp_start_valid && launch_warp_start.warp == warp_t'(warp) |->
        outstanding_q[warp] == '0 && owed_q[warp] == '0 && !warp_state_busy[warp]);

  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gzws_scoreboard gzws_scoreboard_checker #(
    .NUM_WARPS    (NUM_WARPS),
    .WARP_WIDTH   (WARP_WIDTH),
    .NUM_LANES    (NUM_LANES),
    .NUM_REGS     (NUM_REGS),
    .OUTSTANDING_W(OUTSTANDING_W)
) u_scoreboard_checker (.*);
