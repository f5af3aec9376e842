module gzws_hazard_formal
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_COLLECTORS,
    parameter int NUM_REGS,
    parameter int GROUP_SIZE = NUM_WARPS,
    parameter variant_e VARIANT,
    parameter int GROUP_WAIT_LIMIT = BUILD_R.group_wait_limit,
    parameter int CREDIT_WAIT_LIMIT = BUILD_R.credit_wait_limit,
    localparam int OPERAND_READS = NUM_COLLECTORS * NUM_SOURCES,
    `include "gzws_types.svh"
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic     [     NUM_WARPS-1:0]                  fetch_valid,
    input instr_t   [     NUM_WARPS-1:0]                  fetch_instr,
    input logic     [     NUM_WARPS-1:0]                  flush,
    input logic     [     NUM_WARPS-1:0]                  warp_ready,
    input logic     [     NUM_WARPS-1:0]                  warp_live,
    input mask_t    [     NUM_WARPS-1:0]                  warp_mask,
    input logic                                           collector_ready,
    input logic     [NUM_COLLECTORS-1:0][NUM_SOURCES-1:0] collector_read,
    input logic     [NUM_COLLECTORS-1:0]                  collector_take,
    input logic     [NUM_EXEC_UNITS-1:0]                  release_valid,
    input release_t [NUM_EXEC_UNITS-1:0]                  release_record,
    input logic     [NUM_EXEC_UNITS-1:0]                  credit_return,
    input logic                                           watch_request,
    input warp_t                                          observed_warp,
    input reg_t                                           observed_reg
);

  localparam int CREDIT_W = 8;
  localparam int QUEUE_COUNT_W = $clog2(FORMER_QUEUE_DEPTH + 1);

  logic started_q = 1'b0;

  // buffer heads
  logic [NUM_WARPS-1:0] ibuf_head_valid;
  instr_t [NUM_WARPS-1:0] ibuf_head_instr;

  // reconvergence unit
  count_t [NUM_WARPS-1:0] reconv_sched_count;

  // units under test
  logic sched_ibuf_pop_valid_s0;
  warp_t sched_ibuf_pop_warp_s0;
  logic sched_issue_valid_s1;
  issue_t sched_issue_s1;
  logic sched_csr_idle;
  logic [NUM_WARPS-1:0] scoreboard_sched_pass;
  logic [NUM_WARPS-1:0] scoreboard_sched_long_wait;
  logic [NUM_WARPS-1:0] scoreboard_warp_drained;
  logic [NUM_WARPS-1:0] scoreboard_writeback_owed;
  logic former_sched_queue_pop;
  logic former_operand_alloc_valid_c0;
  subwarp_t former_operand_alloc_c0;
  logic operand_former_ready_c0;
  source_read_t [FORMER_READS-1:0] former_scoreboard_reads;
  source_read_t [OPERAND_READS-1:0] operand_scoreboard_reads;
  logic former_csr_subwarp;
  logic [NUM_EXEC_UNITS-1:0] writeback_scoreboard_release_valid;
  release_t [NUM_EXEC_UNITS-1:0] writeback_scoreboard_release;
  logic [NUM_EXEC_UNITS-1:0] writeback_sched_credit_return;

  // collectors
  logic [NUM_COLLECTORS-1:0] collector_busy_q;
  warp_t [NUM_COLLECTORS-1:0] collector_warp_q;
  logic [NUM_COLLECTORS-1:0][NUM_SOURCES-1:0] collector_unread_q;
  reg_t [NUM_COLLECTORS-1:0][NUM_SOURCES-1:0] collector_reg_q;
  logic [NUM_COLLECTORS-1:0] collector_free;
  logic [NUM_COLLECTORS-1:0] collector_alloc;
  logic alloc_transfer;

  // credits the units hold
  logic [NUM_EXEC_UNITS-1:0] charge;
  logic [CREDIT_W-1:0] charged_q[NUM_EXEC_UNITS];
  instr_t pick_instr;

  // reset in the first cycle, free afterwards
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // a head holds until it is popped or flushed, and a new one is never picked in its first cycle
  // because eligibility is registered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ibuf_head_valid <= '0;
    end else begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        if (sched_ibuf_pop_valid_s0 && sched_ibuf_pop_warp_s0 == warp_t'(warp) ||
            !ibuf_head_valid[warp]) begin
          ibuf_head_valid[warp] <= fetch_valid[warp];
        end else if (flush[warp]) begin
          ibuf_head_valid[warp] <= 1'b0;
        end
      end
    end
  end

  // only the fields that the scheduler and scoreboard look at are free
  always_ff @(posedge clk) begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      if (sched_ibuf_pop_valid_s0 && sched_ibuf_pop_warp_s0 == warp_t'(warp) ||
          !ibuf_head_valid[warp]) begin
        ibuf_head_instr[warp] <= '0;
        ibuf_head_instr[warp].unit <= fetch_instr[warp].unit;
        ibuf_head_instr[warp].src_valid <= fetch_instr[warp].src_valid;
        ibuf_head_instr[warp].src_reg <= fetch_instr[warp].src_reg;
        ibuf_head_instr[warp].dst_valid <= fetch_instr[warp].dst_valid;
        ibuf_head_instr[warp].dst_reg <= fetch_instr[warp].dst_reg;
      end
    end
  end

  // active masks are never empty and k matches the packing
  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      reconv_sched_count[warp] = u_props.subwarp_count(warp_mask[warp]);
      assume (warp_mask[warp] != '0);
    end
  end

  // a source stays unread until the environment reads it, and a collector frees only once
  // every source of it is read
  always_comb begin
    for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
      collector_free[collector] = !collector_busy_q[collector] ||
          (collector_take[collector] && collector_unread_q[collector] == '0);
    end
    collector_alloc = collector_free & (~collector_free + 1'b1);
  end

  assign operand_former_ready_c0 = collector_ready && collector_free != '0;
  assign alloc_transfer = former_operand_alloc_valid_c0 && operand_former_ready_c0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collector_busy_q   <= '0;
      collector_unread_q <= '0;
    end else begin
      for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
        if (alloc_transfer && collector_alloc[collector]) begin
          collector_busy_q[collector]   <= 1'b1;
          collector_unread_q[collector] <= former_operand_alloc_c0.src_valid;
        end else if (collector_free[collector]) begin
          collector_busy_q[collector]   <= 1'b0;
          collector_unread_q[collector] <= '0;
        end else begin
          collector_unread_q[collector] <= collector_unread_q[collector] &
              ~collector_read[collector];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
      if (alloc_transfer && collector_alloc[collector]) begin
        collector_warp_q[collector] <= former_operand_alloc_c0.warp;
        collector_reg_q[collector]  <= former_operand_alloc_c0.src_reg;
      end
    end
  end

  always_comb begin
    for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
      for (int source = 0; source < NUM_SOURCES; source++) begin
        operand_scoreboard_reads[collector*NUM_SOURCES+source].valid =
            collector_busy_q[collector] && collector_unread_q[collector][source];
        operand_scoreboard_reads[collector*NUM_SOURCES+source].warp = collector_warp_q[collector];
        operand_scoreboard_reads[collector*NUM_SOURCES+source].register_index =
            collector_reg_q[collector][source];
      end
    end
  end

  // releases come only for writes issued and not yet released, one per register and cycle
  always_comb begin
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      if (release_valid[unit]) begin
        assume (release_record[unit].write);
        assume (u_props.pending_q[release_record[unit].warp][release_record[unit].register_index] !=
                '0);
        for (int other = unit + 1; other < NUM_EXEC_UNITS; other++) begin
          assume (!release_valid[other] || release_record[other].warp != release_record[unit].warp ||
                  release_record[other].register_index != release_record[unit].register_index);
        end
      end
    end
  end

  assign writeback_scoreboard_release_valid = release_valid;
  assign writeback_scoreboard_release = release_record;

  // credits come back only for sub-warps charged at the pick
  assign pick_instr = ibuf_head_instr[sched_ibuf_pop_warp_s0];

  always_comb begin
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      charge[unit] = sched_ibuf_pop_valid_s0 && is_exec_unit(pick_instr.unit) &&
          pick_instr.unit == unit_e'(unit);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
        charged_q[unit] <= '0;
      end
    end else begin
      for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
        charged_q[unit] <= charged_q[unit] - CREDIT_W'(credit_return[unit]) +
            (charge[unit] ? CREDIT_W'(reconv_sched_count[sched_ibuf_pop_warp_s0]) : '0);
      end
    end
  end

  always_comb begin
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      if (credit_return[unit]) begin
        assume (charged_q[unit] != '0);
      end
    end
  end

  assign writeback_sched_credit_return = credit_return;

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
      .ibuf_head_valid              (ibuf_head_valid),
      .ibuf_head_instr              (ibuf_head_instr),
      .reconv_sched_ready           (warp_ready),
      .reconv_sched_mask            (warp_mask),
      .reconv_sched_count           (reconv_sched_count),
      .reconv_sched_barrier_wait    ('0),
      .reconv_warp_live             (warp_live),
      .scoreboard_sched_pass        (scoreboard_sched_pass),
      .scoreboard_sched_long_wait   (scoreboard_sched_long_wait),
      .writeback_sched_credit_return(writeback_sched_credit_return),
      .former_sched_queue_pop       (former_sched_queue_pop),
      .launch_warp_start_valid      (1'b0),
      .launch_warp_start            ('0),
      .sched_ibuf_pop_valid_s0      (sched_ibuf_pop_valid_s0),
      .sched_ibuf_pop_warp_s0       (sched_ibuf_pop_warp_s0),
      .sched_issue_valid_s1         (sched_issue_valid_s1),
      .sched_issue_s1               (sched_issue_s1),
      .sched_csr_idle               (sched_csr_idle)
  );

  gzws_scoreboard #(
      .NUM_WARPS     (NUM_WARPS),
      .WARP_WIDTH    (WARP_WIDTH),
      .NUM_LANES     (NUM_LANES),
      .NUM_COLLECTORS(NUM_COLLECTORS),
      .NUM_REGS      (NUM_REGS)
  ) u_scoreboard (
      .clk                               (clk),
      .rst_n                             (rst_n),
      .ibuf_head_valid                   (ibuf_head_valid),
      .ibuf_head_instr                   (ibuf_head_instr),
      .sched_issue_valid_s1              (sched_issue_valid_s1),
      .sched_issue_s1                    (sched_issue_s1),
      .former_scoreboard_reads           (former_scoreboard_reads),
      .operand_scoreboard_reads          (operand_scoreboard_reads),
      .writeback_scoreboard_taken_valid  ('0),
      .writeback_scoreboard_taken_warp   ('0),
      .writeback_scoreboard_release_valid(writeback_scoreboard_release_valid),
      .writeback_scoreboard_release      (writeback_scoreboard_release),
      .launch_warp_start_valid           (1'b0),
      .launch_warp_start                 ('0),
      .scoreboard_sched_pass             (scoreboard_sched_pass),
      .scoreboard_sched_long_wait        (scoreboard_sched_long_wait),
      .scoreboard_warp_drained           (scoreboard_warp_drained),
      .scoreboard_writeback_owed         (scoreboard_writeback_owed)
  );

  gzws_former #(
      .NUM_WARPS (NUM_WARPS),
      .WARP_WIDTH(WARP_WIDTH),
      .NUM_LANES (NUM_LANES),
      .NUM_REGS  (NUM_REGS),
      .VARIANT   (VARIANT)
  ) u_former (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .sched_issue_valid_s1         (sched_issue_valid_s1),
      .sched_issue_s1               (sched_issue_s1),
      .former_sched_queue_pop       (former_sched_queue_pop),
      .former_operand_alloc_valid_c0(former_operand_alloc_valid_c0),
      .former_operand_alloc_c0      (former_operand_alloc_c0),
      .operand_former_ready_c0      (operand_former_ready_c0),
      .former_scoreboard_reads      (former_scoreboard_reads),
      .former_csr_subwarp           (former_csr_subwarp)
  );

  gzws_top_formal_checker #(
      .NUM_WARPS     (NUM_WARPS),
      .WARP_WIDTH    (WARP_WIDTH),
      .NUM_LANES     (NUM_LANES),
      .NUM_COLLECTORS(NUM_COLLECTORS),
      .NUM_REGS      (NUM_REGS),
      .VARIANT       (VARIANT),
      .CHECK_THREADS (1'b0),
      .CHECK_HAZARDS (1'b1)
  ) u_props (
      .clk                               (clk),
      .rst_n                             (rst_n),
      .ibuf_head_instr                   (ibuf_head_instr),
      .sched_ibuf_pop_valid_s0           (sched_ibuf_pop_valid_s0),
      .sched_ibuf_pop_warp_s0            (sched_ibuf_pop_warp_s0),
      .sched_issue_valid_s1              (sched_issue_valid_s1),
      .sched_issue_s1                    (sched_issue_s1),
      .former_operand_alloc_valid_c0     (former_operand_alloc_valid_c0),
      .former_operand_alloc_c0           (former_operand_alloc_c0),
      .operand_former_ready_c0           (operand_former_ready_c0),
      .operand_scoreboard_reads          (operand_scoreboard_reads),
      .writeback_scoreboard_release_valid(writeback_scoreboard_release_valid),
      .writeback_scoreboard_release      (writeback_scoreboard_release),
      .launch_warp_start_valid           (1'b0),
      .launch_warp_start                 ('0),
      .watch_request                     (watch_request)
  );

  // one register of one warp, taken in the first cycle and held, stands for all of them,
  // because no check of a register depends on another register
  warp_t observed_warp_q;
  reg_t  observed_reg_q;

  always_ff @(posedge clk) begin
    if (!started_q) begin
      observed_warp_q <= observed_warp;
      observed_reg_q  <= observed_reg;
    end
  end

  // no instruction reads a register with a pending write, nor overwrites one an older
  // instruction has yet to read
  always_comb begin
    if (rst_n) begin
      a_hazard_pick :
      assert (sched_ibuf_pop_warp_s0 != observed_warp_q ||
                              u_props.g_hazards.pick_ok[observed_reg_q]);
      a_hazard_issue :
      assert (sched_issue_s1.warp != observed_warp_q || u_props.g_hazards.issue_ok[observed_reg_q]);
      a_hazard_collect :
      assert (u_props.watch_warp_q != observed_warp_q ||
                                 u_props.g_hazards.collect_ok[observed_reg_q]);
      a_hazard_war_pick :
      assert (sched_ibuf_pop_warp_s0 != observed_warp_q ||
                                  u_props.g_hazards.war_pick_ok[observed_reg_q]);
      a_hazard_war_collect :
      assert (u_props.watch_warp_q != observed_warp_q ||
                                     u_props.g_hazards.war_collect_ok[observed_reg_q]);
    end
  end

  logic [QUEUE_COUNT_W-1:0] queue_used;
  logic                     issue_exec;

  // the scheduler counts an entry from the pick, one cycle before the former queue is written
  assign issue_exec = sched_issue_valid_s1 && is_exec_unit(sched_issue_s1.instr.unit);
  assign queue_used = u_scheduler.queue_count_q - QUEUE_COUNT_W'(issue_exec);

  `include "gzws_former_lemmas.svh"

  function automatic logic reads_register(logic [NUM_SOURCES-1:0] src_valid,
                                          reg_t [NUM_SOURCES-1:0] src_reg, reg_t register_index);
    return u_props.reads_register(src_valid, src_reg, register_index);
  endfunction

  // sources of the watched instruction
  logic [NUM_SOURCES-1:0] watch_src_valid_q;
  reg_t [NUM_SOURCES-1:0] watch_src_reg_q;

  always_ff @(posedge clk) begin
    if (u_props.watch_start) begin
      watch_src_valid_q <= sched_issue_s1.instr.src_valid;
      watch_src_reg_q   <= sched_issue_s1.instr.src_reg;
    end
  end

  // reads of the observed register still owed by the former, and whether an instruction ahead of
  // the watched one reads its destination
  logic [SUM_W-1:0] former_unread;
  logic             older_reads_dst;
  logic             watch_sources_match;

  always_comb begin
    former_unread = '0;
    if (u_former.output_valid_q && u_former.output_subwarp_q.warp == observed_warp_q &&
        reads_register(
            u_former.output_subwarp_q.src_valid, u_former.output_subwarp_q.src_reg, observed_reg_q
        )) begin
      former_unread = 1'b1;
    end
    if (u_former.work_instr_q.warp == observed_warp_q && reads_register(
            u_former.work_instr_q.src_valid, u_former.work_instr_q.src_reg, observed_reg_q
        )) begin
      former_unread = former_unread + subwarp_count(u_former.work_remaining_q);
    end
    for (int entry = 0; entry < FORMER_QUEUE_DEPTH; entry++) begin
      if (u_former.queue_valid_q[entry] &&
          u_former.queue_entries_q[entry].instr.warp == observed_warp_q &&
          reads_register(
              u_former.queue_entries_q[entry].instr.src_valid,
              u_former.queue_entries_q[entry].instr.src_reg,
              observed_reg_q
          )) begin
        former_unread = former_unread + subwarp_count(u_former.queue_entries_q[entry].mask);
      end
    end
  end

  always_comb begin
    logic output_reads;
    logic work_reads;
    output_reads = u_former.output_valid_q &&
        u_former.output_subwarp_q.warp == u_props.watch_warp_q &&
        reads_register(u_former.output_subwarp_q.src_valid, u_former.output_subwarp_q.src_reg,
                       u_props.watch_dst_q);
    work_reads = u_former.work_active && u_former.work_instr_q.warp == u_props.watch_warp_q &&
        reads_register(u_former.work_instr_q.src_valid, u_former.work_instr_q.src_reg,
                       u_props.watch_dst_q);
    older_reads_dst = 1'b0;
    watch_sources_match = 1'b1;
    if (watch_stage_q == WATCH_QUEUE) begin
      older_reads_dst = output_reads || work_reads;
      for (int entry = 0; entry < FORMER_QUEUE_DEPTH; entry++) begin
        if (entry_ahead[entry] && u_former.queue_valid_q[entry] &&
            u_former.queue_entries_q[entry].mask != '0 &&
            u_former.queue_entries_q[entry].instr.warp == u_props.watch_warp_q &&
            reads_register(
                u_former.queue_entries_q[entry].instr.src_valid,
                u_former.queue_entries_q[entry].instr.src_reg,
                u_props.watch_dst_q
            )) begin
          older_reads_dst = 1'b1;
        end
      end
      watch_sources_match =
          u_former.queue_entries_q[watch_slot_q].instr.src_valid == watch_src_valid_q &&
          u_former.queue_entries_q[watch_slot_q].instr.src_reg == watch_src_reg_q;
    end else if (watch_stage_q == WATCH_WORK) begin
      older_reads_dst = u_props.watch_ahead_q != '0 && output_reads;
      watch_sources_match = u_former.work_instr_q.src_valid == watch_src_valid_q &&
          u_former.work_instr_q.src_reg == watch_src_reg_q &&
          (u_props.watch_ahead_q != '0 || !u_former.output_valid_q ||
           u_former.output_subwarp_q.src_valid == watch_src_valid_q &&
           u_former.output_subwarp_q.src_reg == watch_src_reg_q);
    end else begin
      watch_sources_match = u_former.output_subwarp_q.src_valid == watch_src_valid_q &&
          u_former.output_subwarp_q.src_reg == watch_src_reg_q;
    end
  end

  // invariants of the scoreboard and scheduler, for the observed register
  always_comb begin
    if (rst_n) begin
      a_pending_count :
      assert (u_props.pending_q[observed_warp_q][observed_reg_q] ==
                                {1'b0, u_scoreboard.count_q[observed_warp_q][observed_reg_q]} &&
                                u_scoreboard.count_q[observed_warp_q][observed_reg_q] <=
                                count_t'(ROWS));
      a_unread_count :
      assert (SUM_W'(u_props.unread_q[observed_warp_q][observed_reg_q]) == former_unread);
      a_queue_count : assert (u_scheduler.queue_count_q <= QUEUE_COUNT_W'(FORMER_QUEUE_DEPTH));
    end
  end

  for (genvar warp = 0; warp < NUM_WARPS; warp++) begin : g_warp_lemmas
    always_comb begin
      if (rst_n) begin
        a_picked :
        assert (u_scheduler.picked_q[warp] ==
                           (sched_issue_valid_s1 && sched_issue_s1.warp == warp_t'(warp)));
      end
    end
  end

  always_comb begin
    if (rst_n && u_props.watch_valid_q) begin
      a_watch_sources : assert (watch_sources_match);
      if (u_props.watch_warp_q == observed_warp_q) begin
        a_watch_not_older :
        assert (!reads_register(
            watch_src_valid_q, watch_src_reg_q, observed_reg_q
        ) || !u_props.watch_older_q[observed_reg_q]);
        if (u_props.watch_first_q && u_props.watch_dst_valid_q &&
            u_props.watch_dst_q == observed_reg_q) begin
          a_watch_dst_read :
          assert (!older_reads_dst && !u_props.collector_unread(observed_warp_q, observed_reg_q));
        end
      end
    end
  end

  // cases the proof must reach: a head held back by a hazard and picked once it clears, and the
  // same instruction at its collector
  logic [NUM_WARPS-1:0] raw_held_q;
  logic [NUM_WARPS-1:0] waw_held_q;
  logic [NUM_WARPS-1:0] war_held_q;
  logic [NUM_WARPS-1:0] raw_now;
  logic [NUM_WARPS-1:0] waw_now;
  logic [NUM_WARPS-1:0] war_now;
  logic                 pick_exec;
  logic                 pick_raw_held_q;
  logic                 pick_war_held_q;
  logic                 watch_raw_held_q;
  logic                 watch_war_held_q;

  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      instr_t head;
      head = ibuf_head_instr[warp];
      raw_now[warp] = 1'b0;
      for (int source = 0; source < NUM_SOURCES; source++) begin
        if (head.src_valid[source] && u_props.pending_q[warp][head.src_reg[source]] != '0) begin
          raw_now[warp] = 1'b1;
        end
      end
      waw_now[warp] = head.dst_valid && u_props.pending_q[warp][head.dst_reg] != '0;
      war_now[warp] = head.dst_valid && (u_props.unread_q[warp][head.dst_reg] != '0 ||
                                         u_props.collector_unread(warp_t'(warp), head.dst_reg));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_held_q <= '0;
      waw_held_q <= '0;
      war_held_q <= '0;
    end else begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        if (!ibuf_head_valid[warp] || !is_exec_unit(
                ibuf_head_instr[warp].unit
            ) || sched_ibuf_pop_valid_s0 && sched_ibuf_pop_warp_s0 == warp_t'(warp)) begin
          raw_held_q[warp] <= 1'b0;
          waw_held_q[warp] <= 1'b0;
          war_held_q[warp] <= 1'b0;
        end else begin
          raw_held_q[warp] <= raw_held_q[warp] || raw_now[warp];
          waw_held_q[warp] <= waw_held_q[warp] || waw_now[warp];
          war_held_q[warp] <= war_held_q[warp] || war_now[warp];
        end
      end
    end
  end

  assign pick_exec = sched_ibuf_pop_valid_s0 && is_exec_unit(pick_instr.unit);

  always_ff @(posedge clk) begin
    pick_raw_held_q <= raw_held_q[sched_ibuf_pop_warp_s0];
    pick_war_held_q <= war_held_q[sched_ibuf_pop_warp_s0];
    if (u_props.watch_start) begin
      watch_raw_held_q <= pick_raw_held_q;
      watch_war_held_q <= pick_war_held_q;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_raw_pick : cover (pick_exec && raw_held_q[sched_ibuf_pop_warp_s0]);
      c_waw_pick : cover (pick_exec && waw_held_q[sched_ibuf_pop_warp_s0]);
      c_war_pick : cover (pick_exec && war_held_q[sched_ibuf_pop_warp_s0]);
      c_raw_collect : cover (u_props.transfer && u_props.watch_own && watch_raw_held_q);
      c_war_collect :
      cover (u_props.transfer && u_props.watch_own && u_props.watch_first_q && watch_war_held_q);
    end
  end

endmodule
