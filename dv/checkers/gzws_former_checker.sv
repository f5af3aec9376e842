// the assertions sample the asynchronous reset on the clock, as intended
/* verilator lint_off SYNCASYNCNET */
module gzws_former_checker
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_REGS,
    parameter variant_e VARIANT,
    `include "gzws_types.svh"
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  sched_issue_valid_s1,
    input issue_t                                sched_issue_s1,
    input logic                                  former_sched_queue_pop,
    input logic                                  former_operand_alloc_valid_c0,
    input subwarp_t                              former_operand_alloc_c0,
    input logic                                  operand_former_ready_c0,
    input source_read_t [      FORMER_READS-1:0] former_scoreboard_reads,
    input logic                                  queue_push,
    input logic                                  queue_pop,
    input logic         [FORMER_QUEUE_DEPTH-1:0] queue_valid_q
);

  localparam int MODEL_DEPTH = 2 * FORMER_QUEUE_DEPTH;
  localparam int MODEL_INDEX_W = $clog2(MODEL_DEPTH);

  typedef struct packed {
    warp_t  warp;
    instr_t instr;
    mask_t  remaining;
  } model_entry_t;

  model_entry_t                     model_entries       [MODEL_DEPTH];
  logic         [MODEL_INDEX_W-1:0] model_head;
  logic         [MODEL_INDEX_W-1:0] model_tail;
  logic         [  MODEL_INDEX_W:0] model_count;
  model_entry_t                     expected;
  mask_t                            emitted;
  lanes_t                           expected_lane_valid;
  lane_rows_t                       expected_lane_row;
  logic                             transfer;
  logic                             model_push;
  logic                             fields_match;
  logic                             lanes_match;
  logic                             reads_cover;
  logic                             unused_issue_count;

  assign unused_issue_count = ^sched_issue_s1.count;

  assign transfer = former_operand_alloc_valid_c0 && operand_former_ready_c0;
  assign model_push = sched_issue_valid_s1 && is_exec_unit(
      sched_issue_s1.instr.unit
  ) && sched_issue_s1.mask != '0;
  assign expected = model_entries[model_head];

  // threads carried by the sub-warp on offer
  always_comb begin
    emitted = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (former_operand_alloc_c0.lane_valid[lane]) begin
        emitted[int'(former_operand_alloc_c0.lane_row[lane])*NUM_LANES+lane] = 1'b1;
      end
    end
  end

  // expected packing of the remaining threads
  always_comb begin
    expected_lane_valid = '0;
    expected_lane_row   = '0;
    if (VARIANT == VARIANT_R) begin
      for (int row = ROWS - 1; row >= 0; row--) begin
        if (expected.remaining[row*NUM_LANES+:NUM_LANES] != '0) begin
          expected_lane_valid = expected.remaining[row*NUM_LANES+:NUM_LANES];
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            expected_lane_row[lane] = row_t'(row);
          end
        end
      end
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int row = ROWS - 1; row >= 0; row--) begin
          if (expected.remaining[row*NUM_LANES+lane]) begin
            expected_lane_valid[lane] = 1'b1;
            expected_lane_row[lane]   = row_t'(row);
          end
        end
      end
    end
  end

  always_comb begin
    lanes_match = former_operand_alloc_c0.lane_valid == expected_lane_valid;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (expected_lane_valid[lane] &&
          former_operand_alloc_c0.lane_row[lane] != expected_lane_row[lane]) begin
        lanes_match = 1'b0;
      end
    end
  end

  assign fields_match = former_operand_alloc_c0.warp == expected.warp &&
      former_operand_alloc_c0.tag.warp == expected.warp &&
      former_operand_alloc_c0.unit == expected.instr.unit &&
      former_operand_alloc_c0.opcode == expected.instr.opcode &&
      former_operand_alloc_c0.imm == expected.instr.imm &&
      former_operand_alloc_c0.pc == expected.instr.pc &&
      former_operand_alloc_c0.tag.dst_reg == expected.instr.dst_reg &&
      former_operand_alloc_c0.tag.dst_valid == expected.instr.dst_valid &&
      former_operand_alloc_c0.tag.branch == (expected.instr.branch && expected.instr.unit == UNIT_ALU) &&
      former_operand_alloc_c0.src_valid == expected.instr.src_valid &&
      former_operand_alloc_c0.src_reg == expected.instr.src_reg;

  // every source of an instruction with threads still to allocate is exported
  function automatic logic source_exported(warp_t warp, reg_t register_index);
    for (int read = 0; read < FORMER_READS; read++) begin
      if (former_scoreboard_reads[read].valid && former_scoreboard_reads[read].warp == warp &&
          former_scoreboard_reads[read].register_index == register_index) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always_comb begin
    reads_cover = 1'b1;
    for (int offset = 0; offset < MODEL_DEPTH; offset++) begin
      for (int source = 0; source < NUM_SOURCES; source++) begin
        if (offset < int'(model_count) &&
            model_entries[MODEL_INDEX_W'(int'(model_head) + offset)].instr.src_valid[source] &&
            !source_exported(
                model_entries[MODEL_INDEX_W'(int'(model_head)+offset)].warp,
                model_entries[MODEL_INDEX_W'(int'(model_head)+offset)].instr.src_reg[source]
            )) begin
          reads_cover = 1'b0;
        end
      end
    end
  end

  // reference queue of instructions with threads left to emit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_head  <= '0;
      model_tail  <= '0;
      model_count <= '0;
    end else begin
      logic popped;
      popped = 1'b0;
      if (transfer && model_count != '0) begin
        model_entries[model_head].remaining <= expected.remaining & ~emitted;
        if ((expected.remaining & ~emitted) == '0) begin
          model_head <= model_head + 1'b1;
          popped = 1'b1;
        end
      end
      if (model_push) begin
        model_entries[model_tail].warp <= sched_issue_s1.warp;
        model_entries[model_tail].instr <= sched_issue_s1.instr;
        model_entries[model_tail].remaining <= sched_issue_s1.mask;
        model_tail <= model_tail + 1'b1;
      end
      model_count <= model_count + (MODEL_INDEX_W + 1)'(model_push) - (MODEL_INDEX_W + 1)'(popped);
    end
  end

  // queue bounds
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_valid_q != '1 || queue_pop)
  else $error("former queue written while full");

  a_model_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) model_count <= (MODEL_INDEX_W + 1)'(FORMER_QUEUE_DEPTH + 2))
  else $error("more instructions in the former than it can hold");

  a_pop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) former_sched_queue_pop |-> $past(queue_pop))
  else $error("queue pop pulse without a pop");

  // allocation port
  a_alloc_reset :
  assert property (@(posedge clk) !rst_n |-> !former_operand_alloc_valid_c0)
  else $error("sub-warp offered in reset");

  a_alloc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      former_operand_alloc_valid_c0 && !operand_former_ready_c0 |=>
      former_operand_alloc_valid_c0 && $stable(
      former_operand_alloc_c0
  ))
  else $error("sub-warp changed or withdrawn while stalled");

  // each active thread once, in packing order
  a_alloc_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      former_operand_alloc_valid_c0 |-> model_count != '0)
  else $error("sub-warp without a pending instruction");

  a_alloc_packing :
  assert property (@(posedge clk) disable iff (!rst_n)
      former_operand_alloc_valid_c0 && model_count != '0 |-> lanes_match && emitted != '0)
  else $error("sub-warp lanes differ from the expected packing");

  a_alloc_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      former_operand_alloc_valid_c0 && model_count != '0 |-> fields_match)
  else $error("sub-warp fields differ from its instruction");

  // war visibility
  a_reads_cover :
  assert property (@(posedge clk) disable iff (!rst_n) reads_cover)
  else $error("unread source missing from the former reads");

endmodule

bind gzws_former gzws_former_checker #(
    .NUM_WARPS (NUM_WARPS),
    .WARP_WIDTH(WARP_WIDTH),
    .NUM_LANES (NUM_LANES),
    .NUM_REGS  (NUM_REGS),
    .VARIANT   (VARIANT)
) u_former_checker (.*);
