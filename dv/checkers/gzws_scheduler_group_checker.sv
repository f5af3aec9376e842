// the probe reads the same pick and eligibility signals as the waiting-rule checker and
// prints the fetch-group figures at the end of the test
/* verilator lint_off SYNCASYNCNET */
module gzws_scheduler_group_checker
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int GROUP_SIZE,
    parameter int GROUP_WAIT_LIMIT,
    parameter int QUEUE_COUNT_W
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic [     NUM_WARPS-1:0]                  eligible_q,
    input logic [     NUM_WARPS-1:0]                  ibuf_head_valid,
    input logic [     NUM_WARPS-1:0]                  credit_ok,
    input logic [     NUM_WARPS-1:0]                  head_exec,
    input logic [     NUM_WARPS-1:0][EXEC_UNIT_W-1:0] head_unit,
    input logic [NUM_EXEC_UNITS-1:0][  NUM_WARPS-1:0] unit_allow_q,
    input logic [ QUEUE_COUNT_W-1:0]                  queue_count_q,
    input logic [     NUM_WARPS-1:0]                  pick_onehot,
    input logic [     NUM_WARPS-1:0]                  active_members,
    input logic [     NUM_WARPS-1:0]                  reconv_warp_live,
    input logic [     NUM_WARPS-1:0]                  scoreboard_sched_long_wait,
    input logic [     NUM_WARPS-1:0]                  reconv_sched_barrier_wait,
    input logic [     NUM_WARPS-1:0]                  reconv_sched_stopped,
    input logic [     NUM_WARPS-1:0]                  overdue_members,
    input logic                                       pick_priority
);

  logic   [NUM_WARPS-1:0] ready;
  logic   [NUM_WARPS-1:0] pickable;
  logic   [NUM_WARPS-1:0] waiting_q;
  int                     waited_q              [NUM_WARPS];
  int                     pickable_q            [NUM_WARPS];
  int                     outside_q             [NUM_WARPS];
  logic                   group_stalled;
  logic                   group_stalled_q;
  logic                   stopped_member_q;
  logic   [NUM_WARPS-1:0] active_members_q;
  logic                   started_q;
  longint                 picks;
  longint                 moves;
  longint                 stalled_moves;
  longint                 stopped_moves;
  longint                 overdue_picks;
  longint                 fallback_picks;
  longint                 idle_with_pickable;
  longint                 idle_no_ready;
  longint                 idle_queue_full;
  longint                 idle_refused;
  longint                 outside_waits;
  int                     longest_wait;
  int                     longest_wait_warp;
  int                     longest_wait_pickable;
  int                     longest_wait_outside;
  longint                 stalled_cycles;
  longint                 cycle;
  longint                 longest_wait_cycle;
  longint                 first_busy_move_cycle;

  assign ready = eligible_q & ibuf_head_valid;
  // a unit reserved for another warp refuses the head as a lack of credits does
  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      pickable[warp] = ready[warp] && (!head_exec[warp] || (credit_ok[warp] &&
          unit_allow_q[head_unit[warp]][warp] && int'(queue_count_q) < FORMER_QUEUE_DEPTH));
    end
  end
  assign group_stalled = (active_members & reconv_warp_live & ~scoreboard_sched_long_wait &
      ~reconv_sched_barrier_wait & ~reconv_sched_stopped) == '0;

  initial begin
    picks = 0;
    moves = 0;
    stalled_moves = 0;
    stopped_moves = 0;
    overdue_picks = 0;
    fallback_picks = 0;
    idle_with_pickable = 0;
    idle_no_ready = 0;
    idle_queue_full = 0;
    idle_refused = 0;
    outside_waits = 0;
    longest_wait = 0;
    longest_wait_warp = -1;
    longest_wait_pickable = 0;
    longest_wait_outside = 0;
    stalled_cycles = 0;
    cycle = 0;
    longest_wait_cycle = -1;
    first_busy_move_cycle = -1;
    gzws_run_end_pkg::parties++;
  end

  // wait of a warp that became ready outside the active group, up to its pick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
      waited_q <= '{default: 0};
      pickable_q <= '{default: 0};
      outside_q <= '{default: 0};
      group_stalled_q <= 1'b0;
      stopped_member_q <= 1'b0;
      active_members_q <= '0;
      started_q <= 1'b0;
    end else begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        if (pick_onehot[warp] || !ready[warp]) begin
          waiting_q[warp]  <= 1'b0;
          waited_q[warp]   <= 0;
          pickable_q[warp] <= 0;
          outside_q[warp]  <= 0;
        end else if (waiting_q[warp] || !active_members[warp]) begin
          waiting_q[warp]  <= 1'b1;
          waited_q[warp]   <= waited_q[warp] + 1;
          pickable_q[warp] <= pickable_q[warp] + int'(pickable[warp]);
          outside_q[warp]  <= outside_q[warp] + int'(!active_members[warp]);
        end
      end
      group_stalled_q <= group_stalled;
      stopped_member_q <= (active_members & reconv_sched_stopped) != '0;
      active_members_q <= active_members;
      started_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (pick_onehot != '0) picks++;
      if ((pick_onehot & overdue_members) != '0) overdue_picks++;
      if (pick_onehot != '0 && !pick_priority) fallback_picks++;
      if (started_q && active_members != active_members_q) begin
        moves++;
        if (group_stalled_q) stalled_moves++;
        else if (first_busy_move_cycle < 0) first_busy_move_cycle = cycle;
        if (stopped_member_q) stopped_moves++;
      end
      if (pick_onehot == '0 && pickable != '0) idle_with_pickable++;

      // why the slot was idle while a warp was live
      if (pick_onehot == '0 && reconv_warp_live != '0 && pickable == '0) begin
        if (ready == '0) idle_no_ready++;
        else if (int'(queue_count_q) >= FORMER_QUEUE_DEPTH) idle_queue_full++;
        else idle_refused++;
      end
      if (group_stalled && (reconv_warp_live & ~active_members) != '0) stalled_cycles++;
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        if (pick_onehot[warp] && waiting_q[warp]) begin
          outside_waits++;
          if (waited_q[warp] > longest_wait) begin
            longest_wait = waited_q[warp];
            longest_wait_warp = warp;
            longest_wait_pickable = pickable_q[warp];
            longest_wait_outside = outside_q[warp];
            longest_wait_cycle = cycle;
          end
        end
      end
    end
  end

  final begin
    if (picks > 0) begin
      $display(
          "fetch groups of %0d: %0d moves, %0d of them off a group stalled on long-latency results, a barrier or a stop, %0d with a stopped member, %0d cycles stalled with a live warp outside",
          GROUP_SIZE, moves, stalled_moves, stopped_moves, stalled_cycles);
      $display(
          "fetch groups of %0d: %0d picks of overdue warps, %0d picks outside the priority set",
          GROUP_SIZE, overdue_picks, fallback_picks);
      $display(
          "fetch groups of %0d: %0d cycles without a pick while a warp had credits, its unit and queue space",
          GROUP_SIZE, idle_with_pickable);
      $display(
          "scheduler: %0d picks, %0d cycles without a pick while a warp was live: %0d with no ready warp, %0d with the former queue full, %0d short of credits or unit",
          picks, idle_no_ready + idle_queue_full + idle_refused, idle_no_ready, idle_queue_full,
          idle_refused);
      if (outside_waits > 0)
        $display(
            "FIGURE group_wait=%0d limit=%0d (warp %0d picked at clock %0d, longest of %0d waits from ready outside the active group to pick: %0d cycles outside, %0d with credits, its unit and queue space)",
            longest_wait,
            GROUP_WAIT_LIMIT,
            longest_wait_warp,
            longest_wait_cycle,
            outside_waits,
            longest_wait_outside,
            longest_wait_pickable
        );
    end
    check_figures();
    gzws_run_end_pkg::close();
  end

  // limits asked for by the kernel knobs check_group_wait, min_stopped_group_moves and
  // max_busy_group_moves
  function automatic void check_figures();
    int wait_limit;
    longint moves_minimum;
    longint busy_moves_limit;
    longint busy_moves;
    wait_limit = gzws_collect_latency_pkg::kernel_knob("check_group_wait");
    moves_minimum = longint'(gzws_collect_latency_pkg::kernel_knob("min_stopped_group_moves"));
    busy_moves_limit = longint'(gzws_collect_latency_pkg::kernel_knob("max_busy_group_moves"));
    busy_moves = moves - stalled_moves;
    if (wait_limit >= 0) begin
      $display("FIGURE group_wait_check=%0d target=%0d %0s (%0d waits measured)", longest_wait,
               wait_limit, outside_waits > 0 && longest_wait <= wait_limit ? "MET" : "MISSED",
               outside_waits);
      if (outside_waits == 0)
        gzws_run_end_pkg::fail(
            "no wait from ready outside the active group to a pick was measured");
      else if (longest_wait > wait_limit)
        gzws_run_end_pkg::miss("group_wait_check", $sformatf(
                               "a warp waited %0d cycles outside the active group, above the kernel's check of %0d",
                               longest_wait,
                               wait_limit
                               ));
    end
    if (moves_minimum >= 0) begin
      $display("FIGURE stopped_group_moves=%0d target=%0d %0s", stopped_moves, moves_minimum,
               stopped_moves >= moves_minimum ? "MET" : "MISSED");
      if (stopped_moves < moves_minimum)
        gzws_run_end_pkg::miss("stopped_group_moves", $sformatf(
                               "%0d group moves off a draining member, below the kernel's minimum of %0d",
                               stopped_moves,
                               moves_minimum
                               ));
    end
    if (busy_moves_limit >= 0) begin
      $display("FIGURE busy_group_moves=%0d target=%0d %0s (first at clock %0d)", busy_moves,
               busy_moves_limit, busy_moves <= busy_moves_limit ? "MET" : "MISSED",
               first_busy_move_cycle);
      if (busy_moves > busy_moves_limit)
        gzws_run_end_pkg::miss("busy_group_moves", $sformatf(
                               "%0d group moves off a busy member, above the kernel's limit of %0d",
                               busy_moves,
                               busy_moves_limit
                               ));
    end
  endfunction

endmodule
/* verilator lint_on SYNCASYNCNET */

bind gzws_scheduler gzws_scheduler_group_checker #(
    .NUM_WARPS       (NUM_WARPS),
    .GROUP_SIZE      (GROUP_SIZE),
    .GROUP_WAIT_LIMIT(GROUP_WAIT_LIMIT),
    .QUEUE_COUNT_W   (QUEUE_COUNT_W)
) u_scheduler_group_checker (.*);
