module gzws_scheduler_formal
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_REGS,
    parameter int GROUP_SIZE = NUM_WARPS,
    parameter int GROUP_WAIT_LIMIT = BUILD_R.group_wait_limit,
    parameter int CREDIT_WAIT_LIMIT = BUILD_R.credit_wait_limit,
    // 1 starts from any state that meets the invariants, with no reset
    parameter bit FREE_START = 1'b0,
    localparam int GROUPS = (NUM_WARPS + GROUP_SIZE - 1) / GROUP_SIZE,
    `include "gzws_types.svh"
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

  localparam int RETURN_BOUND = `GZWS_RETURN_BOUND;
  localparam int POP_BOUND = `GZWS_POP_BOUND;

  // phases of the wait bound, as in the checker's formula
  localparam int PICK_ROUND = (NUM_WARPS + 1) * (POP_BOUND + 1);
  localparam int RESERVATION = ROWS * RETURN_BOUND + PICK_ROUND;
  localparam int IN_SET_LIMIT = CREDIT_WAIT_LIMIT + (CREDIT_WAIT_LIMIT + 1) * PICK_ROUND;
  localparam int STARVING_LIMIT = (NUM_WARPS - 1) * (RESERVATION + 3) + 2;
  localparam int WAIT_LIMIT = 2 + GROUP_WAIT_LIMIT + IN_SET_LIMIT + STARVING_LIMIT + RESERVATION;
  localparam int PHASE_W = $clog2(WAIT_LIMIT + 2);
  localparam int CREDIT_W = $clog2(LSU_CREDITS + 1);

  typedef logic [EXEC_UNIT_W-1:0] exec_unit_t;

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
  logic   [NUM_WARPS-1:0] picked;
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
      picked[warp] = sched_ibuf_pop_valid_s0 && sched_ibuf_pop_warp_s0 == warp_t'(warp);
    end
  end

  // a ready warp stays ready with the same head until it is picked, and is neither waiting
  // on a long-latency result, at a barrier nor stopped
  always_ff @(posedge clk) begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      held_q[warp] <= rst_n && ready[warp] && !picked[warp];
      held_unit_q[warp] <= head_unit[warp];
      held_count_q[warp] <= head_count[warp];
    end
  end

  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      if (rst_n) begin
        assume (head_count[warp] >= count_t'(1) && head_count[warp] <= count_t'(ROWS));
        assume (head_unit[warp] <= UNIT_CTRL);
        if (held_q[warp]) begin
          assume (ready[warp] && head_unit[warp] == held_unit_q[warp] &&
                  head_count[warp] == held_count_q[warp]);
        end
        if (ready[warp]) begin
          assume (!long_wait[warp] && !barrier_wait[warp] && !stopped[warp]);
        end
      end
    end
  end

  // Credits come back only while charged and the queue pops only while it holds entries. A
  // unit with charged credits returns one within RETURN_BOUND cycles (B), and a full queue
  // pops within POP_BOUND cycles (Q).
  always_comb begin
    if (rst_n) begin
      for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
        if (credit_return[unit]) begin
          assume (int'(u_scheduler.credits_q[unit]) != unit_credits(unit));
        end
        assume (int'(u_scheduler.u_scheduler_bound_checker.return_gap_q[unit]) < RETURN_BOUND);
      end
      if (queue_pop) begin
        assume (u_scheduler.queue_count_q != '0);
      end
      assume (int'(u_scheduler.u_scheduler_bound_checker.pop_gap_q) < POP_BOUND);
    end
  end

  gzws_scheduler #(
      .NUM_WARPS        (NUM_WARPS),
      .WARP_WIDTH       (WARP_WIDTH),
      .NUM_LANES        (NUM_LANES),
      .NUM_REGS         (NUM_REGS),
      .GROUP_SIZE       (GROUP_SIZE),
      .GROUP_WAIT_LIMIT (GROUP_WAIT_LIMIT),
      .CREDIT_WAIT_LIMIT(CREDIT_WAIT_LIMIT)
  ) u_scheduler (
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

  // pick rounds: cycles each warp has requested in the priority set without a pick
  logic [NUM_WARPS-1:0][PHASE_W-1:0] round_q;
  logic [NUM_WARPS-1:0] in_round;

  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      in_round[warp] = ready[warp] && !picked[warp] && u_scheduler.eligible_q[warp] &&
          u_scheduler.pick_request[warp] && u_scheduler.priority_members[warp];
    end
  end

  always_ff @(posedge clk) begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      if (!rst_n || !in_round[warp]) begin
        round_q[warp] <= '0;
      end else begin
        round_q[warp] <= round_q[warp] + 1'b1;
      end
    end
  end

  // reservations: cycles each holder has waited, short of credits and then requesting
  logic [NUM_WARPS-1:0] holding;
  logic [NUM_WARPS-1:0][PHASE_W-1:0] collect_q;
  logic [NUM_WARPS-1:0][PHASE_W-1:0] request_q;
  logic [NUM_WARPS-1:0][CREDIT_W-1:0] base_q;
  logic [NUM_WARPS-1:0][CREDIT_W-1:0] unit_credits_now;
  logic [NUM_WARPS-1:0][CREDIT_W-1:0] unit_gap_now;

  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      holding[warp] = ready[warp] && !picked[warp] && u_scheduler.reserved_members[warp] &&
          u_scheduler.starving_q[warp];
      unit_credits_now[warp] = CREDIT_W'(u_scheduler.credits_q[u_scheduler.head_unit[warp]]);
      unit_gap_now[warp] = CREDIT_W'(
          u_scheduler.u_scheduler_bound_checker.return_gap_q[u_scheduler.head_unit[warp]]);
    end
  end

  always_ff @(posedge clk) begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      if (!rst_n || !holding[warp]) begin
        collect_q[warp] <= '0;
        request_q[warp] <= '0;
      end else if (u_scheduler.pick_request[warp]) begin
        request_q[warp] <= request_q[warp] + 1'b1;
      end else begin
        collect_q[warp] <= collect_q[warp] + 1'b1;
      end
      if (holding[warp] && collect_q[warp] == '0 && request_q[warp] == '0) begin
        base_q[warp] <= unit_credits_now[warp];
      end
    end
  end

  // phases of the watched warp's wait
  logic in_set;
  logic holder;
  logic starving_watch;
  logic eligible_watch;
  logic waiting;
  logic [PHASE_W-1:0] wait_watch;
  logic [PHASE_W-1:0] not_eligible_q;
  logic [PHASE_W-1:0] outside_q;
  logic [PHASE_W-1:0] in_set_q;
  logic [PHASE_W-1:0] refused_q;
  logic [PHASE_W-1:0] starving_q;
  logic [PHASE_W-1:0] holder_q;
  logic [PHASE_W-1:0] handover_q;
  logic [PHASE_W-1:0] tenure_q;
  logic [NUM_WARPS-1:0] ahead;
  logic ahead_picked;
  logic [PHASE_W-1:0] ahead_count;
  exec_unit_t watch_unit;
  logic watch_reserved;
  warp_t watch_holder;

  assign in_set = u_scheduler.priority_members[watch_warp];
  assign holder = u_scheduler.reserved_members[watch_warp];
  assign starving_watch = u_scheduler.starving_q[watch_warp];
  assign eligible_watch = u_scheduler.eligible_q[watch_warp];
  assign waiting = ready[watch_warp] && !picked[watch_warp];
  assign wait_watch = PHASE_W'(u_scheduler.u_scheduler_bound_checker.wait_q[watch_warp]);
  assign watch_unit = u_scheduler.head_unit[watch_warp];
  assign watch_reserved = u_scheduler.reserve_valid_q[watch_unit];
  assign watch_holder = u_scheduler.reserve_warp_q[watch_unit];

  // starving warps of the same unit that are older, each of which holds the unit first
  always_comb begin
    ahead_count = '0;
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      ahead[warp] = warp_t'(warp) != watch_warp && u_scheduler.starving_q[warp] &&
          u_scheduler.head_exec[warp] && u_scheduler.head_unit[warp] == watch_unit &&
          u_scheduler.starving_older_q[warp][watch_warp];
      ahead_count = ahead_count + PHASE_W'(ahead[warp]);
    end
    ahead_picked = (ahead & picked) != '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !waiting) begin
      not_eligible_q <= '0;
      outside_q <= '0;
      in_set_q <= '0;
      refused_q <= '0;
      starving_q <= '0;
      holder_q <= '0;
      handover_q <= '0;
      tenure_q <= '0;
    end else if (!eligible_watch) begin
      not_eligible_q <= not_eligible_q + 1'b1;
    end else if (holder) begin
      holder_q <= holder_q + 1'b1;
    end else if (starving_watch) begin
      starving_q <= starving_q + 1'b1;
      if (ahead_picked) begin
        handover_q <= handover_q + 1'b1;
        tenure_q   <= '0;
      end else begin
        tenure_q <= tenure_q + 1'b1;
      end
    end else if (in_set) begin
      in_set_q <= in_set_q + 1'b1;
      if (!u_scheduler.pick_request[watch_warp]) begin
        refused_q <= refused_q + 1'b1;
      end
    end else begin
      outside_q <= outside_q + 1'b1;
    end
  end

  // the round lemma, proved from every state that meets the invariants
  always_comb begin
    if (rst_n) begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        if (FREE_START && first_q) begin
          assume (round_q[warp] == '0);
        end
      end
    end
  end

  for (genvar warp = 0; warp < NUM_WARPS; warp++) begin : g_round
    always_comb begin
      if (rst_n) begin
        s_round : assert (int'(round_q[warp]) < PICK_ROUND);
      end
    end
  end

  // a holder collects its credits, then requests until it is picked
  for (genvar warp = 0; warp < NUM_WARPS; warp++) begin : g_holder
    always_comb begin
      if (rst_n) begin
        m_holder_request :
        assert (request_q[warp] == '0 ||
                (unit_credits_now[warp] >= CREDIT_W'(head_count[warp]) &&
                 request_q[warp] <= round_q[warp] && u_scheduler.reserved_members[warp] &&
                 u_scheduler.starving_q[warp] && held_q[warp]));
        if (collect_q[warp] != '0 && request_q[warp] == '0) begin
          m_holder_collect :
          assert (unit_credits_now[warp] >= base_q[warp] &&
                  int'(collect_q[warp]) <= RETURN_BOUND * int'(unit_credits_now[warp] - base_q[warp]) +
                  int'(unit_gap_now[warp]) && u_scheduler.reserved_members[warp] &&
                  u_scheduler.starving_q[warp] && held_q[warp]);
        end
        m_holder_limit : assert (int'(collect_q[warp]) <= ROWS * RETURN_BOUND);
      end
    end
  end

  // the wait is the sum of its phases, each bounded
  always_comb begin
    if (rst_n) begin
      m_sum :
      assert (int'(wait_watch) ==
              int'(not_eligible_q) + int'(outside_q) + int'(in_set_q) + int'(starving_q) +
              int'(holder_q));
      m_not_eligible : assert (not_eligible_q <= 2 && not_eligible_q <= wait_watch);
      m_in_set :
      assert (int'(in_set_q) <= int'(refused_q) * (PICK_ROUND + 1) +
              ((starving_watch || holder) ? 0 : int'(round_q[watch_warp])) &&
              refused_q <= PHASE_W'(u_scheduler.credit_wait_q[watch_warp]) &&
              (in_set_q == '0 || in_set || !waiting));
      m_in_set_limit : assert (int'(in_set_q) <= IN_SET_LIMIT);
      m_starving_limit : assert (int'(starving_q) <= STARVING_LIMIT);
      m_wait_limit : assert (int'(wait_watch) <= WAIT_LIMIT);
      m_holder :
      assert (holder_q == '0 ||
              int'(holder_q) == int'(collect_q[watch_warp]) + int'(request_q[watch_warp]));
      m_before_starving :
      assert (starving_watch || (handover_q == '0 && tenure_q == '0 && starving_q == '0 &&
                                 holder_q == '0));
      if (waiting && starving_watch && !holder) begin
        m_ahead : assert (int'(handover_q) + int'(ahead_count) <= NUM_WARPS - 1);
        m_starving :
        assert (int'(starving_q) <= int'(handover_q) * (RESERVATION + 3) + int'(tenure_q));
        if (!watch_reserved) begin
          m_no_reservation : assert (tenure_q <= 1);
        end else if (!u_scheduler.starving_q[watch_holder]) begin
          m_stale_reservation : assert (tenure_q == '0);
        end else begin
          m_reservation :
          assert (ahead[watch_holder] && int'(tenure_q) <= int'(collect_q[watch_holder]) +
                  int'(request_q[watch_holder]) + 2);
        end
        if (ahead_count == '0) begin
          m_none_ahead : assert (tenure_q <= 1);
        end
      end
    end
  end

  if (GROUPS > 1) begin : g_outside
    always_comb begin
      if (rst_n) begin
        m_outside : assert (int'(outside_q) <= int'(u_scheduler.g_groups.group_wait_q[watch_warp]));
      end
    end
  end else begin : g_no_outside
    always_comb begin
      if (rst_n) begin
        m_outside : assert (outside_q == '0);
      end
    end
  end

  // a ready warp is picked within the bound
  always_comb begin
    if (rst_n) begin
      a_wait_bound : assert (u_scheduler.u_scheduler_bound_checker.wait_bound_ok[watch_warp]);
    end
  end

  // invariants of the scheduler
  logic [NUM_WARPS-1:0] starving;
  logic [NUM_WARPS-1:0][NUM_WARPS-1:0] older;
  logic [NUM_WARPS-1:0] priority_free;
  logic [NUM_WARPS-1:0] fallback_free;
  logic [NUM_WARPS-1:0] older_ok;

  assign starving = u_scheduler.starving_q;
  assign older = u_scheduler.starving_older_q;
  assign priority_free = ~u_scheduler.u_priority_arbiter.priority_mask_q;
  assign fallback_free = ~u_scheduler.u_fallback_arbiter.priority_mask_q;

  always_comb begin
    if (rst_n) begin
      l_first : assert (first_q == !started_q);
      l_queue : assert (u_scheduler.queue_count_q <= FORMER_QUEUE_DEPTH);
      l_priority_mask : assert ((priority_free & (priority_free + 1'b1)) == '0);
      l_fallback_mask : assert ((fallback_free & (fallback_free + 1'b1)) == '0);
      l_picked_one : assert ((u_scheduler.picked_q & (u_scheduler.picked_q - 1'b1)) == '0);
      if (u_scheduler.held_valid_q) begin
        l_held_winner :
        assert (u_scheduler.eligible_q[u_scheduler.held_warp_q] &&
                held_q[u_scheduler.held_warp_q] &&
                u_scheduler.head_exec[u_scheduler.held_warp_q]);
      end
    end
  end

  if (GROUPS > 1) begin : g_group_lemmas
    function automatic logic [NUM_WARPS-1:0] members(int group);
      logic [NUM_WARPS-1:0] result;
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        result[warp] = warp / GROUP_SIZE == group;
      end
      return result;
    endfunction

    always_comb begin
      if (rst_n) begin
        l_group : assert (u_scheduler.g_groups.active_group_q < GROUPS);
        l_members :
        assert (u_scheduler.g_groups.active_members_q == members(
            int'(u_scheduler.g_groups.active_group_q)
        ));
      end
    end

    for (genvar warp = 0; warp < NUM_WARPS; warp++) begin : g_warp
      always_comb begin
        if (rst_n) begin
          l_group_wait :
          assert (u_scheduler.g_groups.group_wait_q[warp] <= GROUP_WAIT_LIMIT &&
                  (u_scheduler.g_groups.group_wait_q[warp] == '0 || held_q[warp]));
        end
      end
    end
  end

  for (genvar unit = 0; unit < NUM_EXEC_UNITS; unit++) begin : g_unit_lemmas
    always_comb begin
      if (rst_n) begin
        automatic warp_t holder_warp = u_scheduler.reserve_warp_q[unit];
        automatic logic [NUM_WARPS-1:0] allow = '1;
        l_credits : assert (int'(u_scheduler.credits_q[unit]) <= unit_credits(unit));
        if (u_scheduler.reserve_valid_q[unit]) begin
          allow = '0;
          allow[holder_warp] = 1'b1;
        end
        l_allow : assert (u_scheduler.unit_allow_q[unit] == allow);
        if (u_scheduler.reserve_valid_q[unit]) begin
          l_holder :
          assert (u_scheduler.picked_q[holder_warp] ||
                  (starving[holder_warp] && held_q[holder_warp] &&
                   head_unit[holder_warp] == unit_e'(unit)));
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
                starving[warp] == (u_scheduler.credit_wait_q[warp] == CREDIT_WAIT_LIMIT) &&
                (u_scheduler.credit_wait_q[warp] == '0 || held_q[warp]));
        l_held : assert (held_q[warp] == (wait_count != 0));
        l_eligible :
        assert ((!u_scheduler.eligible_q[warp] || held_q[warp]) &&
                (wait_count < 2 || u_scheduler.eligible_q[warp]));
        l_picked : assert (!u_scheduler.picked_q[warp] || wait_count == 0);
        if (starving[warp]) begin
          l_starving :
          assert (held_q[warp] && u_scheduler.eligible_q[warp] && head_unit[warp] != UNIT_CTRL &&
                  !older[warp][warp]);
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
  logic [NUM_WARPS-1:0] overdue;
  logic full_queue;

  assign overdue = u_scheduler.overdue_members;
  assign full_queue = u_scheduler.queue_count_q == FORMER_QUEUE_DEPTH;

  // from a free start both reservations must be made during the trace
  if (FREE_START) begin : g_free_covers
    logic [NUM_EXEC_UNITS-1:0] reserved_later_q;

    always_ff @(posedge clk) begin
      for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
        if (!u_scheduler.reserve_valid_d[unit]) begin
          reserved_later_q[unit] <= 1'b0;
        end else if (!u_scheduler.reserve_valid_q[unit]) begin
          reserved_later_q[unit] <= 1'b1;
        end else begin
          reserved_later_q[unit] <= reserved_later_q[unit] && !first_q;
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        c_two_reservations :
        cover (!first_q && (reserved_later_q & (reserved_later_q - 1'b1)) != '0);
      end
    end
  end else begin : g_reset_covers
    always_comb begin
      if (rst_n) begin
        c_reserve_served :
        cover (sched_ibuf_pop_valid_s0 && u_scheduler.reserve_valid_q[u_scheduler.pick_unit] &&
               u_scheduler.reserve_warp_q[u_scheduler.pick_unit] == sched_ibuf_pop_warp_s0);
        c_every_phase :
        cover (picked[watch_warp] && holder_q != '0 && starving_q != '0 && in_set_q != '0);
      end
    end

    if (GROUPS > 1) begin : g_group_covers
      always_comb begin
        if (rst_n) begin
          c_overdue_picked :
          cover (sched_ibuf_pop_valid_s0 && overdue[sched_ibuf_pop_warp_s0] &&
                 !u_scheduler.active_members[sched_ibuf_pop_warp_s0]);
          c_full_while_overdue : cover (full_queue && overdue != '0);
        end
      end
    end
  end

endmodule
