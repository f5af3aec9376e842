module gzws_hazard_formal
  import gzws_pkg::*;
(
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
    input logic                                           watch_request
);

  localparam int PENDING_W = COUNT_W + 1;
  localparam int CREDIT_W = 8;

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

  // writes owed by the units and credits they hold
  logic [PENDING_W-1:0] owed_q[NUM_WARPS][NUM_REGS];
  logic [PENDING_W-1:0] owed_d[NUM_WARPS][NUM_REGS];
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
      reconv_sched_count[warp] = '0;
      for (int row = 0; row < ROWS; row++) begin
        if (VARIANT == VARIANT_R && warp_mask[warp][row*NUM_LANES+:NUM_LANES] != '0) begin
          reconv_sched_count[warp] = reconv_sched_count[warp] + 1'b1;
        end
      end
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
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      for (int register_index = 0; register_index < NUM_REGS; register_index++) begin
        owed_d[warp][register_index] = owed_q[warp][register_index];
        for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
          if (release_valid[unit] && release_record[unit].warp == warp_t'(warp) &&
              release_record[unit].register_index == reg_t'(register_index)) begin
            owed_d[warp][register_index] = owed_d[warp][register_index] - 1'b1;
          end
        end
        if (sched_issue_valid_s1 && is_exec_unit(
                sched_issue_s1.instr.unit
            ) && sched_issue_s1.instr.dst_valid && sched_issue_s1.warp == warp_t'(warp) &&
                sched_issue_s1.instr.dst_reg == reg_t'(register_index)) begin
          owed_d[warp][register_index] = owed_d[warp][register_index] +
              PENDING_W'(sched_issue_s1.count);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        for (int register_index = 0; register_index < NUM_REGS; register_index++) begin
          owed_q[warp][register_index] <= '0;
        end
      end
    end else begin
      owed_q <= owed_d;
    end
  end

  always_comb begin
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      if (release_valid[unit]) begin
        assume (release_record[unit].write);
        assume (owed_q[release_record[unit].warp][release_record[unit].register_index] != '0);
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

  gzws_scheduler u_scheduler (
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

  gzws_scoreboard u_scoreboard (
      .clk                               (clk),
      .rst_n                             (rst_n),
      .ibuf_head_valid                   (ibuf_head_valid),
      .ibuf_head_instr                   (ibuf_head_instr),
      .sched_issue_valid_s1              (sched_issue_valid_s1),
      .sched_issue_s1                    (sched_issue_s1),
      .former_scoreboard_reads           (former_scoreboard_reads),
      .operand_scoreboard_reads          (operand_scoreboard_reads),
      .writeback_scoreboard_release_valid(writeback_scoreboard_release_valid),
      .writeback_scoreboard_release      (writeback_scoreboard_release),
      .launch_warp_start_valid           (1'b0),
      .launch_warp_start                 ('0),
      .scoreboard_sched_pass             (scoreboard_sched_pass),
      .scoreboard_sched_long_wait        (scoreboard_sched_long_wait),
      .scoreboard_warp_drained           (scoreboard_warp_drained)
  );

  gzws_former u_former (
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
      .CHECK_THREADS(1'b0),
      .CHECK_HAZARDS(1'b1)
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
      .writeback_scoreboard_release_valid(writeback_scoreboard_release_valid),
      .writeback_scoreboard_release      (writeback_scoreboard_release),
      .launch_warp_start_valid           (1'b0),
      .launch_warp_start                 ('0),
      .watch_request                     (watch_request)
  );

  // no instruction reads a register with a pending write from an earlier instruction
  always_comb begin
    if (rst_n) begin
      a_hazard_pick : assert (u_props.g_hazards.hazard_pick_ok);
      a_hazard_issue : assert (u_props.g_hazards.hazard_issue_ok);
      a_hazard_collect : assert (u_props.g_hazards.hazard_collect_ok);
    end
  end

endmodule
