// the counters below restate the waiting rules from the ports and the pick, so a fault
// in the scheduler's own counters shows up as a reservation or group move out of turn
/* verilator lint_off SYNCASYNCNET */
module gzws_scheduler_wait_checker
  import gzws_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_WARPS-1:0] eligible_q,
    input logic [NUM_WARPS-1:0] ibuf_head_valid,
    input logic [NUM_WARPS-1:0] credit_short,
    input logic [NUM_WARPS-1:0] starving_q,
    input logic [NUM_WARPS-1:0] pick_onehot,
    input logic [NUM_WARPS-1:0] launch_clear,
    input logic [NUM_WARPS-1:0] active_members,
    input logic [NUM_WARPS-1:0] reconv_warp_live,
    input logic [NUM_WARPS-1:0] scoreboard_sched_long_wait,
    input logic [NUM_WARPS-1:0] reconv_sched_barrier_wait
);

  int unsigned                 refused         [NUM_WARPS];
  int unsigned                 waited_outside  [NUM_WARPS];
  logic        [NUM_WARPS-1:0] overdue;
  logic                        overdue_outside;
  logic                        group_stalled;

  // cycles refused its unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused <= '{default: 0};
    end else begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        if (pick_onehot[warp] || launch_clear[warp]) begin
          refused[warp] <= 0;
        end else if (credit_short[warp] && !starving_q[warp]) begin
          refused[warp] <= refused[warp] + 1;
        end
      end
    end
  end

  // cycles eligible outside the active group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited_outside <= '{default: 0};
    end else begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        if (pick_onehot[warp] || launch_clear[warp] || !reconv_warp_live[warp]) begin
          waited_outside[warp] <= 0;
        end else if (eligible_q[warp] && ibuf_head_valid[warp] && !active_members[warp] &&
                     !overdue[warp]) begin
          waited_outside[warp] <= waited_outside[warp] + 1;
        end
      end
    end
  end

  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      overdue[warp] = waited_outside[warp] == GROUP_WAIT_LIMIT;
    end
  end

  assign overdue_outside = (overdue & ~active_members) != '0;
  assign group_stalled = (active_members & reconv_warp_live & ~scoreboard_sched_long_wait &
      ~reconv_sched_barrier_wait) == '0;

  // a warp is reserved only after CREDIT_WAIT_LIMIT cycles refused its unit
  for (genvar warp = 0; warp < NUM_WARPS; warp++) begin : g_warp
    a_starving_after_limit :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        starving_q[warp]
    ) |-> refused[warp] >= CREDIT_WAIT_LIMIT)
    else $error("warp %0d reserved credits after %0d refused cycles", warp, refused[warp]);
  end

  // the active group moves only for an overdue warp outside it or when it is stalled
  a_group_move_reason :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      active_members
  ) |-> $past(
      overdue_outside || group_stalled
  ))
  else $error("active group moved without an overdue warp outside it or a stall");

endmodule

bind gzws_scheduler gzws_scheduler_wait_checker u_scheduler_wait_checker (.*);
