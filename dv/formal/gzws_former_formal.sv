module gzws_former_formal
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_COLLECTORS,
    parameter int NUM_REGS,
    parameter variant_e VARIANT,
    `include "gzws_types.svh"
) (
    input logic        clk,
    input logic        rst_n,
    input logic        issue_valid,
    input warp_t       issue_warp,
    input logic  [2:0] issue_unit,
    input mask_t       issue_mask,
    input logic        operand_ready,
    input logic        watch_request
);

  localparam int QUEUE_COUNT_W = $clog2(FORMER_QUEUE_DEPTH + 1);

  logic                             started_q = 1'b0;
  logic         [QUEUE_COUNT_W-1:0] queue_used_q;
  logic         [QUEUE_COUNT_W-1:0] queue_used;
  logic                             issue_exec;

  logic                             sched_issue_valid_s1;
  issue_t                           sched_issue_s1;
  logic                             former_sched_queue_pop;
  logic                             former_operand_alloc_valid_c0;
  subwarp_t                         former_operand_alloc_c0;
  logic                             operand_former_ready_c0;
  source_read_t [ FORMER_READS-1:0] former_scoreboard_reads;
  logic                             former_csr_subwarp;

  // reset in the first cycle, free afterwards
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // issue stream, fields that the former only carries are tied off
  always_comb begin
    sched_issue_valid_s1 = issue_valid;
    sched_issue_s1 = '0;
    sched_issue_s1.warp = issue_warp;
    sched_issue_s1.instr.unit = unit_e'(issue_unit);
    sched_issue_s1.mask = issue_mask;
  end

  assign issue_exec = issue_valid && is_exec_unit(unit_e'(issue_unit));
  assign operand_former_ready_c0 = operand_ready;

  // queue space as the scheduler counts it, entries return with the pop pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_used_q <= '0;
    end else if (issue_exec != former_sched_queue_pop) begin
      queue_used_q <= issue_exec ? queue_used_q + 1'b1 : queue_used_q - 1'b1;
    end
  end

  assign queue_used = queue_used_q;

  always_comb begin
    if (rst_n && issue_exec) begin
      assume (queue_used_q != QUEUE_COUNT_W'(FORMER_QUEUE_DEPTH));
    end
  end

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
      .CHECK_THREADS (1'b1),
      .CHECK_HAZARDS (1'b0)
  ) u_props (
      .clk                               (clk),
      .rst_n                             (rst_n),
      .ibuf_head_instr                   ('0),
      .sched_ibuf_pop_valid_s0           (1'b0),
      .sched_ibuf_pop_warp_s0            ('0),
      .sched_issue_valid_s1              (sched_issue_valid_s1),
      .sched_issue_s1                    (sched_issue_s1),
      .former_operand_alloc_valid_c0     (former_operand_alloc_valid_c0),
      .former_operand_alloc_c0           (former_operand_alloc_c0),
      .operand_former_ready_c0           (operand_former_ready_c0),
      .operand_scoreboard_reads          ('0),
      .writeback_scoreboard_release_valid('0),
      .writeback_scoreboard_release      ('0),
      .launch_warp_start_valid           (1'b0),
      .launch_warp_start                 ('0),
      .watch_request                     (watch_request)
  );

  // every active thread issues exactly once per instruction
  always_comb begin
    if (rst_n) begin
      a_thread_room : assert (u_props.g_threads.thread_room_ok);
      a_thread_owner : assert (u_props.g_threads.thread_owner_ok);
      a_thread_once : assert (u_props.g_threads.thread_once_ok);
      a_thread_count : assert (u_props.g_threads.thread_count_ok);
      a_thread_progress : assert (u_props.g_threads.thread_progress_ok);
    end
  end

  `include "gzws_former_lemmas.svh"

  // cases the proof must reach
  logic watch_done;
  logic rows_mixed;

  assign watch_done = u_props.transfer && u_props.watch_own && u_props.watch_last;

  always_comb begin
    rows_mixed = 1'b0;
    for (int lane = 1; lane < NUM_LANES; lane++) begin
      if (former_operand_alloc_c0.lane_valid[lane] && former_operand_alloc_c0.lane_valid[0] &&
          former_operand_alloc_c0.lane_row[lane] != former_operand_alloc_c0.lane_row[0]) begin
        rows_mixed = 1'b1;
      end
    end
  end

  for (genvar count = 1; count <= ROWS; count++) begin : g_count_covers
    always_comb begin
      if (rst_n) begin
        c_subwarps : cover (watch_done && watch_count_q == count_t'(count));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_single_thread : cover (watch_done && $countones(watch_mask_q) == 1);
      c_full_warp : cover (watch_done && watch_mask_q == '1);
      c_behind_full_queue :
      cover (watch_done && watch_count_q == count_t'(ROWS) && watch_behind_full_q);
      if (VARIANT == VARIANT_C) begin
        c_rows_packed : cover (u_props.watch_own && u_props.transfer && rows_mixed);
      end
    end
  end

endmodule
