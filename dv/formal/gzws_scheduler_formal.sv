module gzws_scheduler_formal
  import gzws_pkg::*;
(
    input logic                        clk,
    input logic   [     NUM_WARPS-1:0] head_valid,
    input unit_e  [     NUM_WARPS-1:0] head_unit,
    input count_t [     NUM_WARPS-1:0] head_count,
    input logic   [     NUM_WARPS-1:0] warp_ready,
    input logic   [     NUM_WARPS-1:0] warp_live,
    input logic   [     NUM_WARPS-1:0] warp_pass,
    input logic   [     NUM_WARPS-1:0] long_wait,
    input logic   [     NUM_WARPS-1:0] barrier_wait,
    input logic   [NUM_EXEC_UNITS-1:0] credit_return,
    input logic                        queue_pop
);

  logic                   started_q = 1'b0;
  logic                   rst_n;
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

  // reset in the first cycle only
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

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
      held_q[warp] <= ready[warp] &&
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
          assume (!long_wait[warp] && !barrier_wait[warp]);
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

  // a ready warp is picked within the bound
  always_comb begin
    if (rst_n) begin
      a_wait_bound : assert (&u_scheduler.u_scheduler_bound_checker.wait_bound_ok);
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
