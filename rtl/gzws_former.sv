module gzws_former
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_REGS,
    parameter variant_e VARIANT,
    `include "gzws_types.svh"
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            sched_issue_valid_s1,
    input  issue_t                          sched_issue_s1,
    output logic                            former_sched_queue_pop,
    output logic                            former_operand_alloc_valid_c0,
    output subwarp_t                        former_operand_alloc_c0,
    input  logic                            operand_former_ready_c0,
    output source_read_t [FORMER_READS-1:0] former_scoreboard_reads,
    output logic                            former_csr_subwarp
);

  localparam int QUEUE_INDEX_W = $clog2(FORMER_QUEUE_DEPTH);
  localparam int WORK_SLOT = FORMER_QUEUE_DEPTH;
  localparam int OUTPUT_SLOT = FORMER_QUEUE_DEPTH + 1;

  typedef struct packed {
    warp_t warp;
    unit_e unit;
    logic [OPCODE_W-1:0] opcode;
    data_t imm;
    pc_t pc;
    tag_t tag;
    logic [NUM_SOURCES-1:0] src_valid;
    reg_t [NUM_SOURCES-1:0] src_reg;
  } former_instr_t;

  typedef struct packed {
    former_instr_t instr;
    mask_t mask;
  } queue_entry_t;

  // queue
  queue_entry_t                           queue_entries_q      [FORMER_QUEUE_DEPTH];
  logic          [FORMER_QUEUE_DEPTH-1:0] queue_valid_q;
  logic          [FORMER_QUEUE_DEPTH-1:0] queue_valid_next;
  logic          [FORMER_QUEUE_DEPTH-1:0] queue_write_select;
  logic          [FORMER_QUEUE_DEPTH-1:0] queue_read_select;
  logic          [     QUEUE_INDEX_W-1:0] queue_write_index_q;
  logic          [     QUEUE_INDEX_W-1:0] queue_read_index_q;
  queue_entry_t                           queue_write_entry;
  queue_entry_t                           queue_head;
  logic                                   queue_push;
  logic                                   queue_pop;
  logic                                   queue_empty;

  // working register
  former_instr_t                          work_instr_q;
  mask_t                                  work_remaining_q;
  logic                                   work_active;
  logic                                   work_advance;
  logic                                   work_last;
  mask_t                                  work_taken;
  mask_t                                  work_remaining_after;
  mask_t                                  work_remaining_next;
  lanes_t                                 subwarp_lane_valid;
  lane_rows_t                             subwarp_lane_row;

  // output register
  logic                                   output_valid_q;
  subwarp_t                               output_subwarp_q;
  subwarp_t                               output_subwarp_next;
  logic                                   output_free;
  logic                                   output_transfer;
  logic                                   queue_pop_q;
  logic                                   subwarp_pulse_q;

  logic                                   unused_issue_fields;

  assign unused_issue_fields = ^{
      sched_issue_s1.instr.target,
      sched_issue_s1.instr.rpc,
      sched_issue_s1.count
  };

  // queue write at S1
  assign queue_push = sched_issue_valid_s1 && is_exec_unit(sched_issue_s1.instr.unit);
  assign queue_empty = queue_valid_q == '0;
  assign queue_head = queue_entries_q[queue_read_index_q];

  always_comb begin
    queue_write_entry.instr.warp = sched_issue_s1.warp;
    queue_write_entry.instr.unit = sched_issue_s1.instr.unit;
    queue_write_entry.instr.opcode = sched_issue_s1.instr.opcode;
    queue_write_entry.instr.imm = sched_issue_s1.instr.imm;
    queue_write_entry.instr.pc = sched_issue_s1.instr.pc;
    queue_write_entry.instr.tag.warp = sched_issue_s1.warp;
    queue_write_entry.instr.tag.dst_reg = sched_issue_s1.instr.dst_reg;
    queue_write_entry.instr.tag.dst_valid = sched_issue_s1.instr.dst_valid;
    // only the alu resolves branches, a branch flag on another unit is ignored
    queue_write_entry.instr.tag.branch = sched_issue_s1.instr.branch &&
        sched_issue_s1.instr.unit == UNIT_ALU;
    queue_write_entry.instr.src_valid = sched_issue_s1.instr.src_valid;
    queue_write_entry.instr.src_reg = sched_issue_s1.instr.src_reg;
    queue_write_entry.mask = sched_issue_s1.mask;
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_entries_q[queue_write_index_q] <= queue_write_entry;
    end
  end

  assign queue_write_select = queue_push ? FORMER_QUEUE_DEPTH'(1) << queue_write_index_q : '0;
  assign queue_read_select  = queue_pop ? FORMER_QUEUE_DEPTH'(1) << queue_read_index_q : '0;
  assign queue_valid_next   = (queue_valid_q & ~queue_read_select) | queue_write_select;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q       <= '0;
      queue_write_index_q <= '0;
      queue_read_index_q  <= '0;
    end else begin
      if (queue_push || queue_pop) begin
        queue_valid_q <= queue_valid_next;
      end
      if (queue_push) begin
        queue_write_index_q <= (queue_write_index_q == QUEUE_INDEX_W'(FORMER_QUEUE_DEPTH - 1)) ?
            '0 : queue_write_index_q + 1'b1;
      end
      if (queue_pop) begin
        queue_read_index_q <= (queue_read_index_q == QUEUE_INDEX_W'(FORMER_QUEUE_DEPTH - 1)) ?
            '0 : queue_read_index_q + 1'b1;
      end
    end
  end

  // sub-warp selection
  if (VARIANT == VARIANT_R) begin : g_rows
    logic [ROWS-1:0] row_occupied;
    logic [ROWS-1:0] row_first;
    row_t            row_index;

    always_comb begin
      for (int row = 0; row < ROWS; row++) begin
        row_occupied[row] = |work_remaining_q[row*NUM_LANES+:NUM_LANES];
      end
    end

    assign row_first = row_occupied & (~row_occupied + 1'b1);

    always_comb begin
      row_index = '0;
      subwarp_lane_valid = '0;
      work_taken = '0;
      for (int row = 0; row < ROWS; row++) begin
        if (row_first[row]) begin
          row_index = row_t'(row);
          subwarp_lane_valid = work_remaining_q[row*NUM_LANES+:NUM_LANES];
          work_taken[row*NUM_LANES+:NUM_LANES] = work_remaining_q[row*NUM_LANES+:NUM_LANES];
        end
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        subwarp_lane_row[lane] = row_index;
      end
    end
  end else begin : g_columns
    logic [NUM_LANES-1:0][ROWS-1:0] column;
    logic [NUM_LANES-1:0][ROWS-1:0] column_first;

    always_comb begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int row = 0; row < ROWS; row++) begin
          column[lane][row] = work_remaining_q[row*NUM_LANES+lane];
        end
        column_first[lane] = column[lane] & (~column[lane] + 1'b1);
      end
    end

    always_comb begin
      work_taken = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        subwarp_lane_valid[lane] = |column[lane];
        subwarp_lane_row[lane]   = '0;
        for (int row = 0; row < ROWS; row++) begin
          if (column_first[lane][row]) begin
            subwarp_lane_row[lane] = row_t'(row);
          end
          work_taken[row*NUM_LANES+lane] = column_first[lane][row];
        end
      end
    end
  end

  assign work_active = work_remaining_q != '0;
  assign work_remaining_after = work_remaining_q & ~work_taken;
  assign work_last = work_remaining_after == '0;
  assign work_remaining_next = queue_pop ? queue_head.mask : work_remaining_after;

  // working register
  assign output_free = !output_valid_q || operand_former_ready_c0;
  assign output_transfer = output_valid_q && operand_former_ready_c0;
  assign work_advance = work_active && output_free;
  assign queue_pop = !queue_empty && (!work_active || (work_advance && work_last));

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      work_instr_q <= queue_head.instr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_remaining_q <= '0;
    end else if (queue_pop || work_advance) begin
      work_remaining_q <= work_remaining_next;
    end
  end

  // output register
  always_comb begin
    output_subwarp_next.warp = work_instr_q.warp;
    output_subwarp_next.unit = work_instr_q.unit;
    output_subwarp_next.opcode = work_instr_q.opcode;
    output_subwarp_next.imm = work_instr_q.imm;
    output_subwarp_next.pc = work_instr_q.pc;
    output_subwarp_next.tag = work_instr_q.tag;
    output_subwarp_next.src_valid = work_instr_q.src_valid;
    output_subwarp_next.src_reg = work_instr_q.src_reg;
    output_subwarp_next.lane_valid = subwarp_lane_valid;
    output_subwarp_next.lane_row = subwarp_lane_row;
  end

  always_ff @(posedge clk) begin
    if (work_advance) begin
      output_subwarp_q <= output_subwarp_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_valid_q <= 1'b0;
    end else if (output_free) begin
      output_valid_q <= work_advance;
    end
  end

  assign former_operand_alloc_valid_c0 = output_valid_q;
  assign former_operand_alloc_c0 = output_subwarp_q;

  // status pulses
  // the queue pop reaches the scheduler one cycle late, which only delays the reuse of an entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_pop_q     <= 1'b0;
      subwarp_pulse_q <= 1'b0;
    end else begin
      queue_pop_q     <= queue_pop;
      subwarp_pulse_q <= output_transfer;
    end
  end

  assign former_sched_queue_pop = queue_pop_q;
  assign former_csr_subwarp = subwarp_pulse_q;

  // unread sources for the war check
  always_comb begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      for (int entry = 0; entry < FORMER_QUEUE_DEPTH; entry++) begin
        former_scoreboard_reads[entry*NUM_SOURCES+source].valid =
            queue_valid_q[entry] && queue_entries_q[entry].instr.src_valid[source];
        former_scoreboard_reads[entry*NUM_SOURCES+source].warp = queue_entries_q[entry].instr.warp;
        former_scoreboard_reads[entry*NUM_SOURCES+source].register_index =
            queue_entries_q[entry].instr.src_reg[source];
      end
      former_scoreboard_reads[WORK_SLOT*NUM_SOURCES+source].valid =
          work_active && work_instr_q.src_valid[source];
      former_scoreboard_reads[WORK_SLOT*NUM_SOURCES+source].warp = work_instr_q.warp;
      former_scoreboard_reads[WORK_SLOT*NUM_SOURCES+source].register_index =
          work_instr_q.src_reg[source];
      former_scoreboard_reads[OUTPUT_SLOT*NUM_SOURCES+source].valid =
          output_valid_q && output_subwarp_q.src_valid[source];
      former_scoreboard_reads[OUTPUT_SLOT*NUM_SOURCES+source].warp = output_subwarp_q.warp;
      former_scoreboard_reads[OUTPUT_SLOT*NUM_SOURCES+source].register_index =
          output_subwarp_q.src_reg[source];
    end
  end

endmodule
