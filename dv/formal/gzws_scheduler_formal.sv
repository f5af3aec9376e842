module gzws_scheduler_formal
  import gzws_pkg::*;
#(
    // 1 starts from any state that meets the invariants, with no reset
    parameter bit FREE_START = 1'b0,
    // 1 holds every head at the ALU or CTRL, which narrows the search to ALU credit starvation
    parameter bit ALU_HEADS  = 1'b0
) (
    input logic                        clk,
    input logic   [     NUM_WARPS-1:0] head_valid,
    input unit_e  [     NUM_WARPS-1:0] head_unit,
    input count_t [     NUM_WARPS-1:0] head_count,
    input logic   [     NUM_WARPS-1:0] warp_ready,
    input logic   [     NUM_WARPS-1:0] warp_live,
    input logic   [     NUM_WARPS-1:0] warp_pass,
    input logic   [     NUM_WARPS-1:0] long_wait,
    input logic   [     NUM_WARPS-1:0] barrier_wait,
    input logic   [     NUM_WARPS-1:0] stopped,
    input logic   [NUM_EXEC_UNITS-1:0] credit_return,
    input logic                        queue_pop,
    input warp_t                       watch_warp
);

  logic                   started_q = 1'b0;
  logic                   first_q = 1'b1;
  logic                   rst_n;
  warp_t                  watch_q;
  instr_t [NUM_WARPS-1:0] ibuf_head_instr;
  mask_t  [NUM_WARPS-1:0] reconv_sched_mask;
  logic                   sched_ibuf_pop_valid_s0;
  warp_t                  sched_ibuf_pop_warp_s0;
  logic                   sched_issue_valid_s1;
  issue_t                 sched_issue_s1;
  logic                   sched_csr_idle;
  logic   [NUM_WARPS-1:0] ready;
  logic   [NUM_WARPS-1:0] held_q;
  unit_e  [NUM_WARPS-1:0] held_unit_q;
  count_t [NUM_WARPS-1:0] held_count_q;

  // reset in the first cycle only, or never from a free start
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    first_q   <= 1'b0;
    watch_q   <= watch_warp;
  end

  assign rst_n = FREE_START || started_q;

  // the watched warp is fixed for the whole trace
  always_comb begin
    if (!first_q) begin
      assume (watch_warp == watch_q);
    end
  end

  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      ibuf_head_instr[warp] = '0;
      ibuf_head_instr[warp].unit = head_unit[warp];
      reconv_sched_mask[warp] = '0;
      ready[warp] = head_valid[warp] && warp_ready[warp] && warp_live[warp] && warp_pass[warp];
    end
  end

  // a ready warp stays ready with the same head until it is picked, and is neither waiting
  // on a long-latency result nor at a barrier
  always_ff @(posedge clk) begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      held_q[warp] <= rst_n && ready[warp] &&
          !(sched_ibuf_pop_valid_s0 && sched_ibuf_pop_warp_s0 == warp_t'(warp));
      held_unit_q[warp] <= head_unit[warp];
      held_count_q[warp] <= head_count[warp];
    end
  end

  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      if (rst_n) begin
        assume (head_count[warp] >= count_t'(1) && head_count[warp] <= count_t'(ROWS));
        if (held_q[warp]) begin
          assume (ready[warp] && head_unit[warp] == held_unit_q[warp] &&
                  head_count[warp] == held_count_q[warp]);
        end
        if (ready[warp]) begin
          assume (!long_wait[warp] && !barrier_wait[warp] && !stopped[warp]);
        end
        if (ALU_HEADS) begin
          assume (head_unit[warp] == UNIT_ALU || head_unit[warp] == UNIT_CTRL);
        end
      end
    end
  end

  // credits come back only while charged and the queue pops only while it holds entries,
  // both within the gaps of the bound checker
  always_comb begin
    if (rst_n) begin
      for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
        if (credit_return[unit]) begin
          assume (u_scheduler.credits_q[unit] != 8'(unit_credits(unit)));
        end
      end
      if (queue_pop) begin
        assume (u_scheduler.queue_count_q != '0);
      end
      assume (!u_scheduler.u_scheduler_bound_checker.env_slow);
    end
  end

  gzws_scheduler u_scheduler (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .ibuf_head_valid              (head_valid),
      .ibuf_head_instr              (ibuf_head_instr),
      .reconv_sched_ready           (warp_ready),
      .reconv_sched_mask            (reconv_sched_mask),
      .reconv_sched_count           (head_count),
      .reconv_sched_barrier_wait    (barrier_wait),
      .reconv_sched_stopped         (stopped),
      .reconv_warp_live             (warp_live),
      .scoreboard_sched_pass        (warp_pass),
      .scoreboard_sched_long_wait   (long_wait),
      .writeback_sched_credit_return(credit_return),
      .former_sched_queue_pop       (queue_pop),
      .launch_warp_start_valid      (1'b0),
      .launch_warp_start            ('0),
      .sched_ibuf_pop_valid_s0      (sched_ibuf_pop_valid_s0),
      .sched_ibuf_pop_warp_s0       (sched_ibuf_pop_warp_s0),
      .sched_issue_valid_s1         (sched_issue_valid_s1),
      .sched_issue_s1               (sched_issue_s1),
      .sched_csr_idle               (sched_csr_idle)
  );

  // a ready warp is picked within the bound. From a free start only the watched warp is
  // checked, and its wait starts in the first cycle.
  always_comb begin
    if (FREE_START) begin
      if (first_q) begin
        assume (u_scheduler.u_scheduler_bound_checker.wait_q[watch_warp] == '0);
      end
      a_wait_bound_watched :
      assert (u_scheduler.u_scheduler_bound_checker.wait_bound_ok[watch_warp]);
    end else if (rst_n) begin
      a_wait_bound : assert (&u_scheduler.u_scheduler_bound_checker.wait_bound_ok);
    end
  end

  // invariants that make the proof inductive
  function automatic logic [NUM_WARPS-1:0] members(int group);
    logic [NUM_WARPS-1:0] result;
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      result[warp] = warp / GROUP_SIZE == group;
    end
    return result;
  endfunction

  logic [NUM_WARPS-1:0] starving;
  logic [NUM_WARPS-1:0][NUM_WARPS-1:0] older;
  logic [NUM_WARPS-1:0] low_free;
  logic [NUM_WARPS-1:0] fallback_low_free;
  logic [NUM_WARPS-1:0] older_ok;

  assign starving = u_scheduler.starving_q;
  assign older = u_scheduler.starving_older_q;
  assign low_free = ~u_scheduler.u_priority_arbiter.priority_mask_q;
  assign fallback_low_free = ~u_scheduler.u_fallback_arbiter.priority_mask_q;

  always_comb begin
    if (rst_n) begin
      l_queue : assert (u_scheduler.queue_count_q <= FORMER_QUEUE_DEPTH);
      l_pop_gap :
      assert (u_scheduler.u_scheduler_bound_checker.pop_gap_q <=
              u_scheduler.u_scheduler_bound_checker.POP_GAP);
      l_arbiter_mask : assert ((low_free & (low_free + 1'b1)) == '0);
      l_fallback_mask : assert ((fallback_low_free & (fallback_low_free + 1'b1)) == '0);
      l_picked_one : assert ((u_scheduler.picked_q & (u_scheduler.picked_q - 1'b1)) == '0);
      l_group : assert (u_scheduler.g_groups.active_group_q < GROUPS);
      l_members :
      assert (u_scheduler.g_groups.active_members_q == members(
          int'(u_scheduler.g_groups.active_group_q)
      ));
    end
  end

  for (genvar unit = 0; unit < NUM_EXEC_UNITS; unit++) begin : g_unit_lemmas
    always_comb begin
      if (rst_n) begin
        automatic warp_t holder = u_scheduler.reserve_warp_q[unit];
        automatic logic [NUM_WARPS-1:0] allow = '1;
        l_credits : assert (int'(u_scheduler.credits_q[unit]) <= unit_credits(unit));
        l_return_gap :
        assert (u_scheduler.u_scheduler_bound_checker.return_gap_q[unit] <=
                u_scheduler.u_scheduler_bound_checker.RETURN_GAP);
        if (u_scheduler.reserve_valid_q[unit]) begin
          allow = '0;
          allow[holder] = 1'b1;
        end
        l_allow : assert (u_scheduler.unit_allow_q[unit] == allow);
        if (u_scheduler.reserve_valid_q[unit]) begin
          l_holder :
          assert (u_scheduler.picked_q[holder] ||
                  (starving[holder] && held_q[holder] && head_unit[holder] == unit_e'(unit)));
        end
      end
    end
  end

  for (genvar warp = 0; warp < NUM_WARPS; warp++) begin : g_warp_lemmas
    always_comb begin
      if (rst_n) begin
        automatic int wait_count = int'(u_scheduler.u_scheduler_bound_checker.wait_q[warp]);
        l_credit_wait :
        assert (u_scheduler.credit_wait_q[warp] <= CREDIT_WAIT_LIMIT &&
                starving[warp] == (u_scheduler.credit_wait_q[warp] == CREDIT_WAIT_LIMIT));
        l_group_wait : assert (u_scheduler.g_groups.group_wait_q[warp] <= GROUP_WAIT_LIMIT);
        l_wait : assert (wait_count <= u_scheduler.u_scheduler_bound_checker.WAIT_BOUND);
        l_held : assert (held_q[warp] == (wait_count != 0));
        l_kept : assert (u_scheduler.u_scheduler_bound_checker.kept_q[warp] == (wait_count != 0));
        l_eligible :
        assert ((!u_scheduler.eligible_q[warp] || held_q[warp]) &&
                (wait_count < 2 || u_scheduler.eligible_q[warp]));
        l_picked : assert (!u_scheduler.picked_q[warp] || wait_count == 0);
        if (starving[warp]) begin
          l_starving : assert (held_q[warp] && head_unit[warp] != UNIT_CTRL && !older[warp][warp]);
        end
        l_older : assert (older_ok[warp]);
      end
    end
  end

  // starving warps are ordered by age, ties broken by index
  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      older_ok[warp] = 1'b1;
      for (int other = 0; other < NUM_WARPS; other++) begin
        if (other != warp && starving[warp] && starving[other]) begin
          if (older[warp][other] == older[other][warp]) begin
            older_ok[warp] = 1'b0;
          end
          for (int third = 0; third < NUM_WARPS; third++) begin
            if (starving[third] && older[warp][other] && older[other][third] &&
                !older[warp][third]) begin
              older_ok[warp] = 1'b0;
            end
          end
        end
      end
    end
  end

  // cases the proof must reach
  logic group_pulled_q;
  logic reserved_q;

  always_ff @(posedge clk) begin
    group_pulled_q <= rst_n && (u_scheduler.g_groups.overdue &
        ~u_scheduler.g_groups.active_members_q) != '0 &&
        u_scheduler.g_groups.active_group_d != u_scheduler.g_groups.active_group_q;
    reserved_q <= rst_n && u_scheduler.reserve_valid_q != '0;
  end

  always_comb begin
    if (rst_n) begin
      c_group_pulled : cover (group_pulled_q);
      c_reserved : cover (reserved_q);
      c_reserve_served :
      cover (reserved_q && sched_ibuf_pop_valid_s0 &&
                                u_scheduler.reserve_valid_q[u_scheduler.pick_unit] &&
                                u_scheduler.reserve_warp_q[u_scheduler.pick_unit] ==
                                sched_ibuf_pop_warp_s0);
    end
  end

endmodule
