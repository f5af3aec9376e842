module gzws_scheduler_checker
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_REGS,
    parameter int CREDIT_W,
    parameter int QUEUE_COUNT_W,
    `include "gzws_types.svh"
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic   [     NUM_WARPS-1:0]                  ibuf_head_valid,
    input logic   [     NUM_WARPS-1:0]                  eligible_q,
    input logic   [NUM_EXEC_UNITS-1:0]                  writeback_sched_credit_return,
    input logic                                         former_sched_queue_pop,
    input logic   [     NUM_WARPS-1:0]                  pick_onehot,
    input logic                                         pick_valid,
    input warp_t                                        pick_warp,
    input logic                                         pick_exec,
    input logic   [   EXEC_UNIT_W-1:0]                  pick_unit,
    input count_t                                       pick_count,
    input logic   [NUM_EXEC_UNITS-1:0][   CREDIT_W-1:0] credits_q,
    input logic   [ QUEUE_COUNT_W-1:0]                  queue_count_q,
    input logic   [NUM_EXEC_UNITS-1:0]                  reserve_valid_q,
    input warp_t  [NUM_EXEC_UNITS-1:0]                  reserve_warp_q,
    input logic   [     NUM_WARPS-1:0]                  head_exec,
    input logic   [     NUM_WARPS-1:0][EXEC_UNIT_W-1:0] head_unit,
    input logic   [     NUM_WARPS-1:0]                  credit_ok,
    input logic   [NUM_EXEC_UNITS-1:0][  NUM_WARPS-1:0] unit_allow_q,
    input logic   [     NUM_WARPS-1:0]                  pick_request,
    input logic   [     NUM_WARPS-1:0]                  priority_members,
    input logic                                         pick_priority,
    input logic                                         queue_free,
    input logic                                         queue_blocked,
    input logic                                         held_valid_q,
    input logic                                         held_request,
    input warp_t                                        held_warp_q,
    input logic   [     NUM_WARPS-1:0]                  priority_pointer_q,
    input logic   [     NUM_WARPS-1:0]                  fallback_pointer_q,
    input logic                                         sched_ibuf_pop_valid_s0,
    input warp_t                                        sched_ibuf_pop_warp_s0,
    input logic                                         sched_issue_valid_s1,
    /* verilator lint_off UNUSEDSIGNAL */
    input issue_t                                       sched_issue_s1
    /* verilator lint_on UNUSEDSIGNAL */
);

  // assertions are disabled by the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */

  // one pick per cycle, of an eligible warp
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      pick_onehot
  ) && pick_valid == (pick_onehot != '0));

  a_pick_index :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> pick_onehot[pick_warp]);

  a_pick_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid |-> eligible_q[pick_warp] && ibuf_head_valid[pick_warp]);

  a_pop_matches_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_ibuf_pop_valid_s0 == pick_valid && (!pick_valid || sched_ibuf_pop_warp_s0 == pick_warp));

  // the slot never idles while a request no reservation blocks finds queue space
  a_no_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_request != '0 && queue_free |-> pick_valid);

  // the priority set goes first, and a held winner ahead of both levels
  a_priority_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid && !held_request && (pick_request & priority_members) != '0 |->
      pick_priority && priority_members[pick_warp]);

  a_fallback_outside :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid && !held_request && !pick_priority |-> !priority_members[pick_warp]);

  // a winner turned back by a full queue keeps its turn
  a_blocked_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_blocked |=> held_valid_q && held_warp_q == $past(
      pick_warp
  ));

  a_held_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_request && pick_valid |-> pick_warp == held_warp_q);

  // the hold ends at the next pick of any warp
  a_pick_ends_hold :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |=> !held_valid_q);

  a_hold_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_valid_q && eligible_q[held_warp_q] && !pick_valid && !queue_blocked |=>
      held_valid_q && held_warp_q == $past(
      held_warp_q
  ));

  // each pointer moves only on a pick at its own level, to just above the pick
  logic [NUM_WARPS-1:0] above_pick;

  assign above_pick = ~((pick_onehot << 1) - 1'b1) & ~pick_onehot;

  a_priority_pointer_still :
  assert property (@(posedge clk) disable iff (!rst_n) !(pick_valid && pick_priority) |=> $stable(
      priority_pointer_q
  ));

  a_priority_pointer_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid && pick_priority |=> priority_pointer_q == $past(
      above_pick
  ));

  a_fallback_pointer_still :
  assert property (@(posedge clk) disable iff (!rst_n) !(pick_valid && !pick_priority) |=> $stable(
      fallback_pointer_q
  ));

  a_fallback_pointer_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid && !pick_priority |=> fallback_pointer_q == $past(
      above_pick
  ));

  // a warp is not picked in the two cycles after its pick
  a_two_cycle_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid |=> !(pick_valid && pick_warp == $past(
      pick_warp
  )));

  a_two_cycle_second :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid |=> ##1 !(pick_valid && pick_warp == $past(
      pick_warp, 2
  )));

  // the issue register follows the pick
  a_issue_follows_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid |=> sched_issue_valid_s1 && sched_issue_s1.warp == $past(
      pick_warp
  ));

  a_issue_only_after_pick :
  assert property (@(posedge clk) disable iff (!rst_n) !pick_valid |=> !sched_issue_valid_s1);

  // unit credits stay within their limits
  for (genvar unit = 0; unit < NUM_EXEC_UNITS; unit++) begin : g_unit
    a_credit_limit :
    assert property (@(posedge clk) disable iff (!rst_n) credits_q[unit] <= CREDIT_W'(unit_credits(
        unit
    )));

    a_credit_charge :
    assert property (@(posedge clk) disable iff (!rst_n)
      pick_exec && pick_unit == EXEC_UNIT_W'(unit) |-> credits_q[unit] >= CREDIT_W'(pick_count));

    a_credit_return :
    assert property (@(posedge clk) disable iff (!rst_n)
      writeback_sched_credit_return[unit] && !(pick_exec && pick_unit == EXEC_UNIT_W'(unit)) |->
        credits_q[unit] < CREDIT_W'(unit_credits(
        unit
    )));

    // a reserved unit serves only its waiter
    a_reserved_unit :
    assert property (@(posedge clk) disable iff (!rst_n)
      pick_exec && pick_unit == EXEC_UNIT_W'(unit) && reserve_valid_q[unit] |->
        pick_warp == reserve_warp_q[unit]);
  end

  // former queue occupancy
  a_queue_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_count_q <= QUEUE_COUNT_W'(FORMER_QUEUE_DEPTH));

  a_queue_charge :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_exec |-> queue_count_q != QUEUE_COUNT_W'(FORMER_QUEUE_DEPTH));

  a_queue_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    former_sched_queue_pop |-> queue_count_q != '0);

  // test plan cover points
  logic [NUM_WARPS-1:0] credit_refused;
  logic [NUM_WARPS-1:0] reserve_refused;
  logic                 reserve_served;

  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      credit_refused[warp] = eligible_q[warp] && ibuf_head_valid[warp] && head_exec[warp] &&
          !credit_ok[warp];
      reserve_refused[warp] = eligible_q[warp] && ibuf_head_valid[warp] && head_exec[warp] &&
          credit_ok[warp] && !unit_allow_q[head_unit[warp]][warp];
    end
    reserve_served = pick_exec && reserve_valid_q[pick_unit] &&
        pick_warp == reserve_warp_q[pick_unit];
  end

  c_credit_refused :
  cover property (@(posedge clk) disable iff (!rst_n) credit_refused != '0);

  c_reserve_holds_other :
  cover property (@(posedge clk) disable iff (!rst_n) reserve_refused != '0);

  c_reserve_served :
  cover property (@(posedge clk) disable iff (!rst_n) reserve_served);

  c_former_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    queue_count_q == QUEUE_COUNT_W'(FORMER_QUEUE_DEPTH));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gzws_scheduler gzws_scheduler_checker #(
    .NUM_WARPS    (NUM_WARPS),
    .WARP_WIDTH   (WARP_WIDTH),
    .NUM_LANES    (NUM_LANES),
    .NUM_REGS     (NUM_REGS),
    .CREDIT_W     (CREDIT_W),
    .QUEUE_COUNT_W(QUEUE_COUNT_W)
) u_scheduler_checker (
    .priority_pointer_q(u_priority_arbiter.priority_mask_q),
    .fallback_pointer_q(u_fallback_arbiter.priority_mask_q),
    .*
);
