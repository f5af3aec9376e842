// the counters below restate the waiting rules from the ports and the pick, so a fault
// in the scheduler's own counters shows up as a reservation or group move out of turn
/* verilator lint_off SYNCASYNCNET */
module gzws_scheduler_wait_checker
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int GROUP_SIZE,
    parameter int GROUP_WAIT_LIMIT,
    parameter int CREDIT_WAIT_LIMIT
) (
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
    input logic [NUM_WARPS-1:0] reconv_sched_barrier_wait,
    input logic [NUM_WARPS-1:0] reconv_sched_stopped,
    input logic [NUM_WARPS-1:0] pick_request,
    input logic [NUM_WARPS-1:0] overdue_members
);

  localparam int GROUPS = (NUM_WARPS + GROUP_SIZE - 1) / GROUP_SIZE;

  int unsigned                 refused       [NUM_WARPS];
  int unsigned                 waited_outside[NUM_WARPS];
  int unsigned                 passed_over   [NUM_WARPS];
  logic        [NUM_WARPS-1:0] overdue;
  logic                        group_stalled;
  logic        [NUM_WARPS-1:0] next_members;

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
        if (pick_onehot[warp] || launch_clear[warp] || !reconv_warp_live[warp] ||
            reconv_sched_stopped[warp]) begin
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

  a_overdue_matches :
  assert property (@(posedge clk) disable iff (!rst_n) overdue_members == overdue)
  else $error("overdue warps %b, expected %b", overdue_members, overdue);

  assign group_stalled = (active_members & reconv_warp_live & ~scoreboard_sched_long_wait &
      ~reconv_sched_barrier_wait & ~reconv_sched_stopped) == '0;

  // members of the first group after the active one that has a live warp
  always_comb begin
    int   active_group;
    logic found;
    active_group = 0;
    found = 1'b0;
    next_members = active_members;
    for (int warp = NUM_WARPS - 1; warp >= 0; warp--) begin
      if (active_members[warp]) begin
        active_group = warp / GROUP_SIZE;
      end
    end
    for (int step = 1; step < GROUPS; step++) begin
      int group;
      logic [NUM_WARPS-1:0] members;
      group = (active_group + step) % GROUPS;
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        members[warp] = warp / GROUP_SIZE == group;
      end
      if (!found && (members & reconv_warp_live) != '0) begin
        found = 1'b1;
        next_members = members;
      end
    end
  end

  // other picks while a warp is overdue and requesting, up to its own pick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_over <= '{default: 0};
    end else begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        if (!overdue[warp] || !pick_request[warp] || pick_onehot[warp]) begin
          passed_over[warp] <= 0;
        end else if (pick_onehot != '0) begin
          passed_over[warp] <= passed_over[warp] + 1;
        end
      end
    end
  end

  // a warp is reserved only after CREDIT_WAIT_LIMIT cycles refused its unit
  for (genvar warp = 0; warp < NUM_WARPS; warp++) begin : g_warp
    a_starving_after_limit :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        starving_q[warp]
    ) |-> refused[warp] >= CREDIT_WAIT_LIMIT)
    else $error("warp %0d reserved credits after %0d refused cycles", warp, refused[warp]);

    // one turn of the priority pointer, plus a held winner of the other level
    a_overdue_served :
    assert property (@(posedge clk) disable iff (!rst_n) passed_over[warp] <= NUM_WARPS)
    else $error("overdue warp %0d passed over by %0d picks", warp, passed_over[warp]);
  end

  // the active group moves only off a stalled group, to the next group with a live warp
  a_group_move_reason :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      active_members
  ) |-> $past(
      group_stalled
  ))
  else $error("active group moved while a member could still issue");

  a_group_move_next :
  assert property (@(posedge clk) disable iff (!rst_n) group_stalled |=> active_members == $past(
      next_members
  ))
  else $error("stalled group did not move to the next group with a live warp");

endmodule

bind gzws_scheduler gzws_scheduler_wait_checker #(
    .NUM_WARPS        (NUM_WARPS),
    .GROUP_SIZE       (GROUP_SIZE),
    .GROUP_WAIT_LIMIT (GROUP_WAIT_LIMIT),
    .CREDIT_WAIT_LIMIT(CREDIT_WAIT_LIMIT)
) u_scheduler_wait_checker (.*);
