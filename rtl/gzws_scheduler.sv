module gzws_scheduler
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_REGS,
    parameter int GROUP_SIZE,
    parameter int GROUP_WAIT_LIMIT,
    parameter int CREDIT_WAIT_LIMIT,
    `include "gzws_types.svh"
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic        [     NUM_WARPS-1:0] ibuf_head_valid,
    input  instr_t      [     NUM_WARPS-1:0] ibuf_head_instr,
    input  logic        [     NUM_WARPS-1:0] reconv_sched_ready,
    input  mask_t       [     NUM_WARPS-1:0] reconv_sched_mask,
    input  count_t      [     NUM_WARPS-1:0] reconv_sched_count,
    // the wait flags steer fetch groups and are left open without them
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [     NUM_WARPS-1:0] reconv_sched_barrier_wait,
    input  logic        [     NUM_WARPS-1:0] reconv_sched_stopped,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [     NUM_WARPS-1:0] reconv_warp_live,
    input  logic        [     NUM_WARPS-1:0] scoreboard_sched_pass,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [     NUM_WARPS-1:0] scoreboard_sched_long_wait,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NUM_EXEC_UNITS-1:0] writeback_sched_credit_return,
    input  logic                             former_sched_queue_pop,
    input  logic                             launch_warp_start_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  warp_start_t                      launch_warp_start,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             sched_ibuf_pop_valid_s0,
    output warp_t                            sched_ibuf_pop_warp_s0,
    output logic                             sched_issue_valid_s1,
    output issue_t                           sched_issue_s1,
    output logic                             sched_csr_idle
);

  function automatic int largest_unit_credits();
    int largest;
    largest = 0;
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      if (unit_credits(unit) > largest) begin
        largest = unit_credits(unit);
      end
    end
    return largest;
  endfunction

  localparam int GROUPS = (NUM_WARPS + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int CREDIT_W = $clog2(largest_unit_credits() + 1);
  localparam int K_VALUES = 1 << COUNT_W;
  localparam int QUEUE_COUNT_W = $clog2(FORMER_QUEUE_DEPTH + 1);
  localparam int CREDIT_WAIT_W = $clog2(CREDIT_WAIT_LIMIT + 1);

  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic [EXEC_UNIT_W-1:0] exec_unit_t;

  // a full warp must fit in the credits of every unit
  for (genvar unit = 0; unit < NUM_EXEC_UNITS; unit++) begin : g_credit_limit
    if (unit_credits(unit) < ROWS) begin : g_error
      $error("credit limit of unit %0d is below ROWS", unit);
    end
  end

  logic       [     NUM_WARPS-1:0]                    eligible_q;
  logic       [     NUM_WARPS-1:0]                    eligible_d;
  logic       [     NUM_WARPS-1:0]                    picked_q;
  logic       [     NUM_WARPS-1:0]                    launch_clear;

  logic       [     NUM_WARPS-1:0]                    head_exec;
  exec_unit_t [     NUM_WARPS-1:0]                    head_unit;
  logic       [     NUM_WARPS-1:0]                    credit_ok;
  logic       [     NUM_WARPS-1:0]                    resource_ok;
  logic       [     NUM_WARPS-1:0]                    pick_request;
  logic       [     NUM_WARPS-1:0]                    priority_request;
  logic       [     NUM_WARPS-1:0]                    priority_grant;
  logic                                               priority_grant_valid;
  warp_t                                              priority_warp;
  logic       [     NUM_WARPS-1:0]                    fallback_request;
  logic       [     NUM_WARPS-1:0]                    fallback_grant;
  logic                                               fallback_grant_valid;
  warp_t                                              fallback_warp;
  logic                                               pick_priority;
  logic       [     NUM_WARPS-1:0]                    arbiter_grant;
  logic                                               arbiter_grant_valid;
  logic                                               queue_blocked;
  logic       [     NUM_WARPS-1:0]                    pick_onehot;
  logic                                               pick_valid;
  warp_t                                              pick_warp;
  logic                                               pick_exec;
  exec_unit_t                                         pick_unit;
  count_t                                             pick_count;

  credit_t    [NUM_EXEC_UNITS-1:0]                    credits_q;
  logic       [NUM_EXEC_UNITS-1:0][     K_VALUES-1:0] credit_at_least;
  logic       [ QUEUE_COUNT_W-1:0]                    queue_count_q;
  logic                                               queue_free;

  logic       [     NUM_WARPS-1:0][CREDIT_WAIT_W-1:0] credit_wait_q;
  logic       [     NUM_WARPS-1:0]                    credit_short;
  logic       [     NUM_WARPS-1:0]                    starving_q;
  logic       [     NUM_WARPS-1:0]                    starving_d;
  logic       [     NUM_WARPS-1:0][    NUM_WARPS-1:0] starving_older_q;
  logic       [NUM_EXEC_UNITS-1:0]                    reserve_valid_q;
  warp_t      [NUM_EXEC_UNITS-1:0]                    reserve_warp_q;
  logic       [NUM_EXEC_UNITS-1:0]                    reserve_valid_d;
  warp_t      [NUM_EXEC_UNITS-1:0]                    reserve_warp_d;
  logic       [NUM_EXEC_UNITS-1:0][    NUM_WARPS-1:0] unit_allow_q;
  logic       [NUM_EXEC_UNITS-1:0][    NUM_WARPS-1:0] unit_allow_d;

  logic       [     NUM_WARPS-1:0]                    active_members;
  logic       [     NUM_WARPS-1:0]                    reserved_members;
  logic       [     NUM_WARPS-1:0]                    priority_members;
  logic       [     NUM_WARPS-1:0]                    overdue_members;
  logic                                               held_valid_q;
  warp_t                                              held_warp_q;
  logic                                               held_priority_q;
  logic                                               held_request;
  logic       [     NUM_WARPS-1:0]                    held_onehot;

  always_comb begin
    launch_clear = '0;
    if (launch_warp_start_valid) begin
      launch_clear[launch_warp_start.warp] = 1'b1;
    end
  end

  // registered eligibility, two-cycle rule
  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      eligible_d[warp] = ibuf_head_valid[warp] && reconv_sched_ready[warp] &&
          reconv_warp_live[warp] && scoreboard_sched_pass[warp] && !pick_onehot[warp] &&
          !picked_q[warp] && !launch_clear[warp];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eligible_q <= '0;
      picked_q   <= '0;
    end else begin
      eligible_q <= eligible_d;
      picked_q   <= pick_onehot & ~launch_clear;
    end
  end

  // live resource check
  always_comb begin
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      for (int count = 0; count < K_VALUES; count++) begin
        credit_at_least[unit][count] = credits_q[unit] >= credit_t'(count);
      end
    end
  end

  assign queue_free = queue_count_q != QUEUE_COUNT_W'(FORMER_QUEUE_DEPTH);

  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      head_exec[warp] = is_exec_unit(ibuf_head_instr[warp].unit);
      head_unit[warp] = exec_unit_t'(ibuf_head_instr[warp].unit);
      credit_ok[warp] = credit_at_least[head_unit[warp]][reconv_sched_count[warp]];
      resource_ok[warp] = !head_exec[warp] ||
          (credit_ok[warp] && unit_allow_q[head_unit[warp]][warp]);
      pick_request[warp] = eligible_q[warp] && ibuf_head_valid[warp] && resource_ok[warp];
    end
  end

  // priority set: the active group, reservation holders and overdue warps
  always_comb begin
    reserved_members = '0;
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      if (reserve_valid_q[unit]) begin
        reserved_members[reserve_warp_q[unit]] = 1'b1;
      end
    end
  end

  assign priority_members = active_members | reserved_members | overdue_members;

  // A winner held back by a full former queue is served first once it requests again, at the
  // level that picked it, because a change in the request set would otherwise hand its turn to
  // a warp earlier in the order.
  assign held_request = held_valid_q && pick_request[held_warp_q];
  assign held_onehot = NUM_WARPS'(1) << held_warp_q;

  // Requests outside the set are all the requests in a cycle where the set has none, so the
  // fallback level needs no wait on the priority level's result.
  always_comb begin
    if (held_request) begin
      priority_request = held_priority_q ? held_onehot : '0;
      fallback_request = held_priority_q ? '0 : held_onehot;
    end else begin
      priority_request = pick_request & priority_members;
      fallback_request = pick_request & ~priority_members;
    end
  end

  // two levels, each with its own pointer
  gzws_rr_arbiter #(
      .NUM_REQUESTS(NUM_WARPS)
  ) u_priority_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (priority_request),
      .advance    (pick_valid),
      .grant      (priority_grant),
      .grant_valid(priority_grant_valid),
      .grant_index(priority_warp)
  );

  gzws_rr_arbiter #(
      .NUM_REQUESTS(NUM_WARPS)
  ) u_fallback_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (fallback_request),
      .advance    (pick_valid && !pick_priority),
      .grant      (fallback_grant),
      .grant_valid(fallback_grant_valid),
      .grant_index(fallback_warp)
  );

  assign pick_priority = priority_grant_valid;
  assign arbiter_grant = pick_priority ? priority_grant : fallback_grant;
  assign arbiter_grant_valid = priority_grant_valid || fallback_grant_valid;
  assign pick_warp = pick_priority ? priority_warp : fallback_warp;

  // the former queue is checked for the round-robin winner only, so a warp that needs an entry
  // keeps its turn while the queue is full instead of losing it to heads that need none
  assign queue_blocked = (arbiter_grant & head_exec) != '0 && !queue_free;
  assign pick_valid = arbiter_grant_valid && !queue_blocked;
  assign pick_onehot = pick_valid ? arbiter_grant : '0;

  // Any pick ends the hold, so a held warp that has lost its request cannot pull the priority
  // pointer back after other warps have been picked past it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q    <= 1'b0;
      held_warp_q     <= '0;
      held_priority_q <= 1'b0;
    end else if (queue_blocked) begin
      held_valid_q    <= 1'b1;
      held_warp_q     <= pick_warp;
      held_priority_q <= pick_priority;
    end else if (held_valid_q) begin
      held_valid_q <= eligible_q[held_warp_q] && !pick_valid;
    end
  end

  assign pick_exec = pick_valid && head_exec[pick_warp];
  assign pick_unit = head_unit[pick_warp];
  assign pick_count = reconv_sched_count[pick_warp];

  assign sched_ibuf_pop_valid_s0 = pick_valid;
  assign sched_ibuf_pop_warp_s0 = pick_warp;

  // issue register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_issue_valid_s1 <= 1'b0;
      sched_csr_idle       <= 1'b0;
    end else begin
      sched_issue_valid_s1 <= pick_valid;
      sched_csr_idle       <= !pick_valid && reconv_warp_live != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      sched_issue_s1.warp  <= pick_warp;
      sched_issue_s1.instr <= ibuf_head_instr[pick_warp];
      sched_issue_s1.mask  <= reconv_sched_mask[pick_warp];
      sched_issue_s1.count <= pick_count;
    end
  end

  // unit credits, charged at the pick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
        credits_q[unit] <= credit_t'(unit_credits(unit));
      end
    end else begin
      for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
        logic charge;
        charge = pick_exec && pick_unit == exec_unit_t'(unit);
        if (charge || writeback_sched_credit_return[unit]) begin
          credits_q[unit] <= credits_q[unit] - (charge ? credit_t'(pick_count) : '0) +
              credit_t'(writeback_sched_credit_return[unit]);
        end
      end
    end
  end

  // former queue entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else if (pick_exec != former_sched_queue_pop) begin
      queue_count_q <= pick_exec ? queue_count_q + 1'b1 : queue_count_q - 1'b1;
    end
  end

  // credit starvation: a warp refused its unit long enough reserves it
  // a warp shut out by another's reservation counts as refused, so waiting warps queue up for
  // the next reservation in age order instead of losing it to warps that were short earlier
  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      credit_short[warp] = eligible_q[warp] && ibuf_head_valid[warp] && !resource_ok[warp];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_wait_q <= '0;
    end else begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        if (pick_onehot[warp] || launch_clear[warp]) begin
          credit_wait_q[warp] <= '0;
        end else if (credit_short[warp] && !starving_q[warp]) begin
          credit_wait_q[warp] <= credit_wait_q[warp] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      starving_d[warp] = !pick_onehot[warp] && !launch_clear[warp] &&
          (starving_q[warp] || (credit_short[warp] &&
          credit_wait_q[warp] == CREDIT_WAIT_W'(CREDIT_WAIT_LIMIT - 1)));
    end
  end

  // age order among starving warps, ties go to the lower index
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starving_q <= '0;
      starving_older_q <= '0;
    end else begin
      starving_q <= starving_d;
      for (int older = 0; older < NUM_WARPS; older++) begin
        for (int younger = 0; younger < NUM_WARPS; younger++) begin
          if (starving_d[younger] && !starving_q[younger]) begin
            starving_older_q[older][younger] <= older != younger &&
                (starving_q[older] || (starving_d[older] && older < younger));
          end else if (starving_d[older] && !starving_q[older]) begin
            starving_older_q[older][younger] <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      logic [NUM_WARPS-1:0] candidates;
      logic                 found;
      logic                 release_reservation;

      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        candidates[warp] = starving_q[warp] && head_exec[warp] &&
            head_unit[warp] == exec_unit_t'(unit);
      end

      release_reservation = pick_onehot[reserve_warp_q[unit]] ||
          !starving_q[reserve_warp_q[unit]] ||
          !reconv_warp_live[reserve_warp_q[unit]];
      reserve_valid_d[unit] = reserve_valid_q[unit] && !release_reservation;
      reserve_warp_d[unit] = reserve_warp_q[unit];

      found = 1'b0;
      if (!reserve_valid_q[unit]) begin
        for (int warp = 0; warp < NUM_WARPS; warp++) begin
          if (!found && candidates[warp] && (candidates & starving_older_column(
                  warp_t'(warp)
              )) == '0) begin
            found = 1'b1;
            reserve_valid_d[unit] = 1'b1;
            reserve_warp_d[unit] = warp_t'(warp);
          end
        end
      end

      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        unit_allow_d[unit][warp] = !reserve_valid_d[unit] || reserve_warp_d[unit] == warp_t'(warp);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_valid_q <= '0;
      reserve_warp_q  <= '0;
      unit_allow_q    <= '1;
    end else begin
      reserve_valid_q <= reserve_valid_d;
      reserve_warp_q  <= reserve_warp_d;
      unit_allow_q    <= unit_allow_d;
    end
  end

  function automatic logic [NUM_WARPS-1:0] starving_older_column(warp_t warp);
    logic [NUM_WARPS-1:0] column;
    for (int older = 0; older < NUM_WARPS; older++) begin
      column[older] = starving_older_q[older][warp];
    end
    return column;
  endfunction

  function automatic logic [GROUPS-1:0][NUM_WARPS-1:0] group_members();
    logic [GROUPS-1:0][NUM_WARPS-1:0] members;
    for (int group = 0; group < GROUPS; group++) begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        members[group][warp] = warp / GROUP_SIZE == group;
      end
    end
    return members;
  endfunction

  // fetch groups
  if (GROUPS > 1) begin : g_groups
    localparam int GROUP_W = $clog2(GROUPS);
    localparam int GROUP_WAIT_W = $clog2(GROUP_WAIT_LIMIT + 1);

    typedef logic [GROUP_W-1:0] group_t;

    localparam logic [GROUPS-1:0][NUM_WARPS-1:0] GROUP_MEMBERS = group_members();

    group_t                                   active_group_q;
    group_t                                   active_group_d;
    logic   [NUM_WARPS-1:0]                   active_members_q;
    logic   [NUM_WARPS-1:0][GROUP_WAIT_W-1:0] group_wait_q;
    logic   [NUM_WARPS-1:0]                   overdue;
    logic   [   GROUPS-1:0]                   group_live;
    logic                                     group_stalled;

    assign active_members = active_members_q;
    assign overdue_members = overdue;

    // A draining warp counts as exited, so a trapped warp waiting on its loads does not hold
    // the group. An overdue warp is served in place and never moves the group.
    assign group_stalled = (active_members_q & reconv_warp_live & ~scoreboard_sched_long_wait &
        ~reconv_sched_barrier_wait & ~reconv_sched_stopped) == '0;

    always_comb begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        overdue[warp] = group_wait_q[warp] == GROUP_WAIT_W'(GROUP_WAIT_LIMIT);
      end
      for (int group = 0; group < GROUPS; group++) begin
        group_live[group] = (GROUP_MEMBERS[group] & reconv_warp_live) != '0;
      end
    end

    // next group with a live warp, round-robin
    always_comb begin
      logic found;
      int   candidate;
      active_group_d = active_group_q;
      found = 1'b0;
      candidate = 0;

      if (group_stalled) begin
        for (int step = 1; step < GROUPS; step++) begin
          candidate = int'(active_group_q) + step;
          if (candidate >= GROUPS) begin
            candidate = candidate - GROUPS;
          end
          if (!found && group_live[candidate]) begin
            found = 1'b1;
            active_group_d = group_t'(candidate);
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_group_q   <= '0;
        active_members_q <= GROUP_MEMBERS[0];
      end else if (active_group_d != active_group_q) begin
        active_group_q   <= active_group_d;
        active_members_q <= GROUP_MEMBERS[active_group_d];
      end
    end

    // wait of eligible warps outside the active group, held while inside
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_wait_q <= '0;
      end else begin
        for (int warp = 0; warp < NUM_WARPS; warp++) begin
          if (pick_onehot[warp] || launch_clear[warp] || !reconv_warp_live[warp] ||
              reconv_sched_stopped[warp]) begin
            group_wait_q[warp] <= '0;
          end else if (eligible_q[warp] && ibuf_head_valid[warp] && !active_members_q[warp] &&
                       !overdue[warp]) begin
            group_wait_q[warp] <= group_wait_q[warp] + 1'b1;
          end
        end
      end
    end
  end else begin : g_no_groups
    assign active_members  = '1;
    assign overdue_members = '0;
  end

endmodule
