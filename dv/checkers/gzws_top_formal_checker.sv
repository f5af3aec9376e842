// the assertions sample the asynchronous reset on the clock, as intended
/* verilator lint_off SYNCASYNCNET */
module gzws_top_formal_checker
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_COLLECTORS,
    parameter int NUM_REGS,
    parameter variant_e VARIANT,
    parameter bit CHECK_THREADS = 1'b1,
    parameter bit CHECK_HAZARDS = 1'b1,
    localparam int OPERAND_READS = NUM_COLLECTORS * NUM_SOURCES,
    `include "gzws_types.svh"
) (
    input logic clk,
    input logic rst_n,
    // only a few fields of each record are looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input instr_t [NUM_WARPS-1:0] ibuf_head_instr,
    input logic sched_ibuf_pop_valid_s0,
    input warp_t sched_ibuf_pop_warp_s0,
    input logic sched_issue_valid_s1,
    input issue_t sched_issue_s1,
    input logic former_operand_alloc_valid_c0,
    input subwarp_t former_operand_alloc_c0,
    input logic operand_former_ready_c0,
    input source_read_t [OPERAND_READS-1:0] operand_scoreboard_reads,
    input logic [NUM_EXEC_UNITS-1:0] writeback_scoreboard_release_valid,
    input release_t [NUM_EXEC_UNITS-1:0] writeback_scoreboard_release,
    input logic launch_warp_start_valid,
    input warp_start_t launch_warp_start,
    input logic watch_request
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int OWED_MAX = (FORMER_QUEUE_DEPTH + 2) * ROWS;
  localparam int OWED_W = $clog2(OWED_MAX + 2);
  localparam int PENDING_W = COUNT_W + 1;
  localparam int UNREAD_W = $clog2(OWED_MAX + 1);

  // an empty-mask instruction ahead in the queue costs the former one idle cycle
  localparam int STALL_LIMIT = FORMER_QUEUE_DEPTH + 2;
  localparam int STALL_W = $clog2(STALL_LIMIT + 2);

  typedef logic [PENDING_W-1:0] pending_t;
  typedef logic [OWED_W-1:0] owed_t;
  typedef logic [UNREAD_W-1:0] unread_t;

  logic                                   model_push;
  logic                                   transfer;
  logic                                   issue_exec;
  logic                                   pick_exec;
  /* verilator lint_off UNUSEDSIGNAL */
  instr_t                                 pick_instr;
  /* verilator lint_on UNUSEDSIGNAL */
  owed_t                                  owed_q;
  owed_t                                  owed_d;

  logic                                   watch_start;
  logic                                   watch_own;
  logic                                   watch_last;
  logic                                   watch_valid_q;
  warp_t                                  watch_warp_q;
  mask_t                                  watch_remaining_q;
  count_t                                 watch_left_q;
  owed_t                                  watch_ahead_q;
  logic     [ NUM_REGS-1:0]               watch_older_q;
  logic                                   watch_first_q;
  logic                                   watch_dst_valid_q;
  reg_t                                   watch_dst_q;
  mask_t                                  emitted;
  logic                                   rows_in_range;
  logic                                   rows_uniform;

  pending_t [NUM_WARPS-1:0][NUM_REGS-1:0] pending_q;
  pending_t [NUM_WARPS-1:0][NUM_REGS-1:0] pending_released;
  pending_t [NUM_WARPS-1:0][NUM_REGS-1:0] pending_d;
  logic     [NUM_WARPS-1:0][NUM_REGS-1:0] pending_left;
  unread_t  [NUM_WARPS-1:0][NUM_REGS-1:0] unread_q;
  unread_t  [NUM_WARPS-1:0][NUM_REGS-1:0] unread_d;
  logic     [ NUM_REGS-1:0]               pick_blocked;
  logic     [ NUM_REGS-1:0]               pick_overwrites;
  logic     [ NUM_REGS-1:0]               issue_blocked;
  logic     [ NUM_REGS-1:0]               collect_blocked;
  logic     [ NUM_REGS-1:0]               collect_overwrites;

  assign model_push = sched_issue_valid_s1 && is_exec_unit(
      sched_issue_s1.instr.unit
  ) && sched_issue_s1.mask != '0;
  assign transfer = former_operand_alloc_valid_c0 && operand_former_ready_c0;
  assign issue_exec = sched_issue_valid_s1 && is_exec_unit(sched_issue_s1.instr.unit);
  assign pick_instr = ibuf_head_instr[sched_ibuf_pop_warp_s0];
  assign pick_exec = sched_ibuf_pop_valid_s0 && is_exec_unit(pick_instr.unit);

  // sub-warps per instruction, rows for variant R and the fullest column for variant C
  function automatic count_t subwarp_count(mask_t mask);
    count_t count;
    count = '0;
    if (VARIANT == VARIANT_R) begin
      for (int row = 0; row < ROWS; row++) begin
        if (mask[row*NUM_LANES+:NUM_LANES] != '0) begin
          count = count + 1'b1;
        end
      end
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        count_t column;
        column = '0;
        for (int row = 0; row < ROWS; row++) begin
          column = column + count_t'(mask[row*NUM_LANES+lane]);
        end
        if (column > count) begin
          count = column;
        end
      end
    end
    return count;
  endfunction

  // sub-warps still owed by every instruction in the former
  always_comb begin
    owed_d = owed_q - OWED_W'(transfer && owed_q != '0);
    if (model_push) begin
      owed_d = owed_d + OWED_W'(subwarp_count(sched_issue_s1.mask));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_d;
    end
  end

  // one instruction at a time is watched from issue to its last sub-warp, the ones ahead of it
  // are counted out by their sub-warp counts
  assign watch_start = model_push && watch_request && !watch_valid_q;
  assign watch_own   = former_operand_alloc_valid_c0 && watch_valid_q && watch_ahead_q == '0;

  always_comb begin
    emitted = '0;
    rows_in_range = 1'b1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (former_operand_alloc_c0.lane_valid[lane]) begin
        if (int'(former_operand_alloc_c0.lane_row[lane]) < ROWS) begin
          emitted[int'(former_operand_alloc_c0.lane_row[lane])*NUM_LANES+lane] = 1'b1;
        end else begin
          rows_in_range = 1'b0;
        end
      end
    end
  end

  // variant R carries one row for the whole sub-warp
  always_comb begin
    rows_uniform = 1'b1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int other = 0; other < NUM_LANES; other++) begin
        if (former_operand_alloc_c0.lane_valid[lane] && former_operand_alloc_c0.lane_valid[other] &&
            former_operand_alloc_c0.lane_row[lane] != former_operand_alloc_c0.lane_row[other]) begin
          rows_uniform = 1'b0;
        end
      end
    end
  end

  assign watch_last = (watch_remaining_q & ~emitted) == '0;

  always_ff @(posedge clk) begin
    if (watch_start) begin
      watch_warp_q      <= sched_issue_s1.warp;
      watch_remaining_q <= sched_issue_s1.mask;
      watch_left_q      <= subwarp_count(sched_issue_s1.mask);
      watch_ahead_q     <= owed_q - OWED_W'(transfer && owed_q != '0);
      watch_older_q     <= pending_left[sched_issue_s1.warp];
      watch_first_q     <= 1'b1;
      watch_dst_valid_q <= sched_issue_s1.instr.dst_valid;
      watch_dst_q       <= sched_issue_s1.instr.dst_reg;
    end else begin
      watch_older_q <= watch_older_q & pending_left[watch_warp_q];
      if (transfer && watch_valid_q) begin
        if (watch_ahead_q != '0) begin
          watch_ahead_q <= watch_ahead_q - 1'b1;
        end else begin
          watch_remaining_q <= watch_remaining_q & ~emitted;
          watch_left_q      <= watch_left_q - 1'b1;
          watch_first_q     <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_valid_q <= 1'b0;
    end else if (watch_start) begin
      watch_valid_q <= 1'b1;
    end else if (transfer && watch_own && (watch_last || watch_left_q <= count_t'(1))) begin
      watch_valid_q <= 1'b0;
    end
  end

  // writes issued and not yet released, per warp and register
  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      for (int register_index = 0; register_index < NUM_REGS; register_index++) begin
        pending_released[warp][register_index] = pending_q[warp][register_index];
        for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
          if (writeback_scoreboard_release_valid[unit] && writeback_scoreboard_release[unit].write &&
              writeback_scoreboard_release[unit].warp == warp_t'(warp) &&
              writeback_scoreboard_release[unit].register_index == reg_t'(register_index) &&
              pending_released[warp][register_index] != '0) begin
            pending_released[warp][register_index] = pending_released[warp][register_index] - 1'b1;
          end
        end
        pending_left[warp][register_index] = pending_released[warp][register_index] != '0;
        pending_d[warp][register_index] = pending_released[warp][register_index];
        if (issue_exec && sched_issue_s1.instr.dst_valid && sched_issue_s1.warp == warp_t'(warp) &&
            sched_issue_s1.instr.dst_reg == reg_t'(register_index)) begin
          pending_d[warp][register_index] = pending_released[warp][register_index] +
              PENDING_W'(sched_issue_s1.count);
        end
        if (launch_warp_start_valid && launch_warp_start.warp == warp_t'(warp)) begin
          pending_d[warp][register_index] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_d;
    end
  end

  // sources still to be read, per warp and register: sub-warps not yet in a collector are counted
  // here, the collectors report their own
  function automatic logic reads_register(logic [NUM_SOURCES-1:0] src_valid,
                                          reg_t [NUM_SOURCES-1:0] src_reg, reg_t register_index);
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (src_valid[source] && src_reg[source] == register_index) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic collector_unread(warp_t warp, reg_t register_index);
    for (int read = 0; read < OPERAND_READS; read++) begin
      if (operand_scoreboard_reads[read].valid && operand_scoreboard_reads[read].warp == warp &&
          operand_scoreboard_reads[read].register_index == register_index) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      for (int register_index = 0; register_index < NUM_REGS; register_index++) begin
        unread_d[warp][register_index] = unread_q[warp][register_index];
        if (transfer && former_operand_alloc_c0.warp == warp_t'(warp) && reads_register(
                former_operand_alloc_c0.src_valid,
                former_operand_alloc_c0.src_reg,
                reg_t'(register_index)
            ) && unread_q[warp][register_index] != '0) begin
          unread_d[warp][register_index] = unread_d[warp][register_index] - 1'b1;
        end
        if (model_push && sched_issue_s1.warp == warp_t'(warp) && reads_register(
                sched_issue_s1.instr.src_valid, sched_issue_s1.instr.src_reg, reg_t'(register_index)
            )) begin
          unread_d[warp][register_index] = unread_d[warp][register_index] +
              UNREAD_W'(subwarp_count(sched_issue_s1.mask));
        end
        if (launch_warp_start_valid && launch_warp_start.warp == warp_t'(warp)) begin
          unread_d[warp][register_index] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unread_q <= '0;
    end else begin
      unread_q <= unread_d;
    end
  end

  // each hazard check is kept per register of the warp involved, so that a proof can take one
  // register at a time; the instruction in s1 is older than the pick and not yet counted
  always_comb begin
    for (int register_index = 0; register_index < NUM_REGS; register_index++) begin
      logic pick_touches;
      logic pick_writes;
      logic s1_writes;
      logic s1_reads;
      pick_writes = pick_instr.dst_valid && pick_instr.dst_reg == reg_t'(register_index);
      pick_touches = pick_writes ||
          reads_register(pick_instr.src_valid, pick_instr.src_reg, reg_t'(register_index));
      s1_writes = issue_exec && sched_issue_s1.warp == sched_ibuf_pop_warp_s0 &&
          sched_issue_s1.instr.dst_valid && sched_issue_s1.count != '0 &&
          sched_issue_s1.instr.dst_reg == reg_t'(register_index);
      s1_reads = model_push && sched_issue_s1.warp == sched_ibuf_pop_warp_s0 && reads_register(
          sched_issue_s1.instr.src_valid, sched_issue_s1.instr.src_reg, reg_t'(register_index));

      pick_blocked[register_index] = pick_touches &&
          (pending_q[sched_ibuf_pop_warp_s0][register_index] != '0 || s1_writes);
      issue_blocked[register_index] = (sched_issue_s1.instr.dst_valid &&
          sched_issue_s1.instr.dst_reg == reg_t'(register_index) ||
          reads_register(sched_issue_s1.instr.src_valid, sched_issue_s1.instr.src_reg, reg_t'(
                         register_index))) && pending_q[sched_issue_s1.warp][register_index] != '0;
      collect_blocked[register_index] =
          reads_register(former_operand_alloc_c0.src_valid, former_operand_alloc_c0.src_reg,
                         reg_t'(register_index)) && watch_older_q[register_index];

      // war at the pick, and at the first collector of the watched instruction, where every
      // older sub-warp is already in a collector
      pick_overwrites[register_index] = pick_writes &&
          (unread_q[sched_ibuf_pop_warp_s0][register_index] != '0 ||
           collector_unread(sched_ibuf_pop_warp_s0, reg_t'(register_index)) || s1_reads);
      collect_overwrites[register_index] = watch_dst_valid_q &&
          watch_dst_q == reg_t'(register_index) &&
          collector_unread(watch_warp_q, reg_t'(register_index));
    end
  end

  // every active thread issues exactly once per instruction
  if (CHECK_THREADS) begin : g_threads
    logic thread_room_ok;
    logic thread_owner_ok;
    logic thread_once_ok;
    logic thread_count_ok;
    logic thread_progress_ok;
    logic [STALL_W-1:0] stall_q;

    assign thread_room_ok = owed_q <= OWED_W'(OWED_MAX);
    assign thread_owner_ok = !former_operand_alloc_valid_c0 || owed_q != '0;
    assign thread_once_ok = !watch_own ||
        (emitted != '0 && (emitted & ~watch_remaining_q) == '0 && rows_in_range &&
        former_operand_alloc_c0.warp == watch_warp_q &&
        (VARIANT != VARIANT_R || rows_uniform));
    assign thread_count_ok = !watch_own || watch_last == (watch_left_q == count_t'(1));
    assign thread_progress_ok = stall_q <= STALL_W'(STALL_LIMIT);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stall_q <= '0;
      end else if (former_operand_alloc_valid_c0 || owed_q == '0) begin
        stall_q <= '0;
      end else if (stall_q != '1) begin
        stall_q <= stall_q + 1'b1;
      end
    end

`ifndef FORMAL
    a_thread_room :
    assert property (@(posedge clk) disable iff (!rst_n) thread_room_ok)
    else $error("more sub-warps owed than the former can hold");

    a_thread_owner :
    assert property (@(posedge clk) disable iff (!rst_n) thread_owner_ok)
    else $error("sub-warp offered with no instruction left to form");

    a_thread_once :
    assert property (@(posedge clk) disable iff (!rst_n) thread_once_ok)
    else $error("sub-warp carries a thread that is not pending in its instruction");

    a_thread_count :
    assert property (@(posedge clk) disable iff (!rst_n) thread_count_ok)
    else $error("instruction formed into the wrong number of sub-warps");

    a_thread_progress :
    assert property (@(posedge clk) disable iff (!rst_n) thread_progress_ok)
    else $error("former idle with threads left to form");
`endif
  end

  // no source is read while a write is owed to it, and no destination while a read is owed
  if (CHECK_HAZARDS) begin : g_hazards
    logic [NUM_REGS-1:0] pick_ok;
    logic [NUM_REGS-1:0] issue_ok;
    logic [NUM_REGS-1:0] collect_ok;
    logic [NUM_REGS-1:0] war_pick_ok;
    logic [NUM_REGS-1:0] war_collect_ok;
    logic                hazard_pick_ok;
    logic                hazard_issue_ok;
    logic                hazard_collect_ok;
    logic                hazard_war_pick_ok;
    logic                hazard_war_collect_ok;

    assign pick_ok = pick_exec ? ~pick_blocked : '1;
    assign issue_ok = issue_exec ? ~issue_blocked : '1;
    assign collect_ok = (transfer && watch_own) ? ~collect_blocked : '1;
    assign war_pick_ok = pick_exec ? ~pick_overwrites : '1;
    assign war_collect_ok = (transfer && watch_own && watch_first_q) ? ~collect_overwrites : '1;

    assign hazard_pick_ok = &pick_ok;
    assign hazard_issue_ok = &issue_ok;
    assign hazard_collect_ok = &collect_ok;
    assign hazard_war_pick_ok = &war_pick_ok;
    assign hazard_war_collect_ok = &war_collect_ok;

`ifndef FORMAL
    a_hazard_pick :
    assert property (@(posedge clk) disable iff (!rst_n) hazard_pick_ok)
    else $error("warp picked with a pending write on a source or its destination");

    a_hazard_issue :
    assert property (@(posedge clk) disable iff (!rst_n) hazard_issue_ok)
    else $error("instruction issued with a pending write on a source or its destination");

    a_hazard_collect :
    assert property (@(posedge clk) disable iff (!rst_n) hazard_collect_ok)
    else $error("sub-warp allocated while an earlier instruction owes one of its sources");

    a_hazard_war_pick :
    assert property (@(posedge clk) disable iff (!rst_n) hazard_war_pick_ok)
    else $error("warp picked whose destination an older instruction has yet to read");

    a_hazard_war_collect :
    assert property (@(posedge clk) disable iff (!rst_n) hazard_war_collect_ok)
    else $error("sub-warp allocated whose destination an older sub-warp has yet to read");
`endif
  end

endmodule
/* verilator lint_on SYNCASYNCNET */

// the formal harnesses instantiate the checker on the units they hold
`ifndef FORMAL
bind gzws_top gzws_top_formal_checker #(
    .NUM_WARPS     (NUM_WARPS),
    .WARP_WIDTH    (WARP_WIDTH),
    .NUM_LANES     (NUM_LANES),
    .NUM_COLLECTORS(NUM_COLLECTORS),
    .NUM_REGS      (NUM_REGS),
    .VARIANT       (VARIANT)
) u_top_formal_checker (
    .*,
    .watch_request(1'b1)
);
`endif
