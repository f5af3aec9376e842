module gzws_writeback
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_BANKS,
    parameter int NUM_REGS,
    parameter variant_e VARIANT,
    `include "gzws_bank_sizes.svh"
    `include "gzws_types.svh"
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_EXEC_UNITS-1:0] writeback_valid,
    output logic [NUM_EXEC_UNITS-1:0] writeback_ready,
    input writeback_t [NUM_EXEC_UNITS-1:0] writeback_record,
    input logic launch_writeback_valid,
    input launch_write_t launch_writeback_write,
    output logic writeback_launch_ready,
    input logic [NUM_LANES-1:0][NUM_BANKS-1:0] operand_writeback_bank_urgent,
    output logic [NUM_LANES-1:0][NUM_BANKS-1:0] writeback_operand_write_valid,
    output logic [NUM_LANES-1:0][NUM_BANKS-1:0][BANK_ADDR_W-1:0] writeback_operand_write_address,
    output data_t [NUM_LANES-1:0][NUM_BANKS-1:0] writeback_operand_write_data,
    input logic [NUM_WARPS-1:0] scoreboard_writeback_owed,
    output logic [NUM_EXEC_UNITS-1:0] writeback_scoreboard_taken_valid,
    output warp_t [NUM_EXEC_UNITS-1:0] writeback_scoreboard_taken_warp,
    output logic [NUM_EXEC_UNITS-1:0] writeback_scoreboard_release_valid,
    output release_t [NUM_EXEC_UNITS-1:0] writeback_scoreboard_release,
    output logic [NUM_EXEC_UNITS-1:0] writeback_sched_credit_return,
    output logic writeback_reconv_branch_valid,
    output branch_record_t writeback_reconv_branch,
    output errors_t writeback_csr_error
);

  localparam int SKID_DEPTH = 2;
  localparam int SKID_COUNT_W = $clog2(SKID_DEPTH + 1);
  localparam int NUM_SLICES = (VARIANT == VARIANT_C) ? NUM_LANES : 1;
  localparam int SLICE_LANES = NUM_LANES / NUM_SLICES;
  localparam int RETIRE_INDEX_W = $clog2(RETIRE_DEPTH);
  localparam int RETIRE_COUNT_W = $clog2(RETIRE_DEPTH + 1);
  localparam int TAG_W = EXEC_UNIT_W + RETIRE_INDEX_W;

  typedef logic [EXEC_UNIT_W-1:0] unit_index_t;
  typedef logic [RETIRE_INDEX_W-1:0] retire_index_t;
  typedef logic [NUM_SLICES-1:0][NUM_BANKS-1:0] slot_mask_t;
  typedef logic [NUM_SLICES-1:0] slices_t;

  // a record in the skid carries the slot queues it needs, decoded on the way in
  typedef struct packed {
    writeback_t record;
    slot_mask_t need;
  } skid_entry_t;

  `include "gzws_bank_of.svh"

  // skids
  skid_entry_t   [NUM_EXEC_UNITS-1:0]                                skid_push_data;
  logic          [NUM_EXEC_UNITS-1:0]                                skid_ready_q;
  logic          [NUM_EXEC_UNITS-1:0]                                skid_push;
  logic          [NUM_EXEC_UNITS-1:0]                                skid_pop;
  logic          [NUM_EXEC_UNITS-1:0]                                skid_valid;
  skid_entry_t   [NUM_EXEC_UNITS-1:0]                                skid_entry;
  writeback_t    [NUM_EXEC_UNITS-1:0]                                skid_head;
  slot_mask_t    [NUM_EXEC_UNITS-1:0]                                skid_need;
  logic          [NUM_EXEC_UNITS-1:0][  SKID_COUNT_W-1:0]            skid_count;

  // record classes
  logic          [NUM_EXEC_UNITS-1:0]                                record_drop;
  logic          [NUM_EXEC_UNITS-1:0]                                branch_request;
  logic          [NUM_EXEC_UNITS-1:0]                                write_request;
  logic          [NUM_EXEC_UNITS-1:0]                                plain_request;
  logic          [NUM_EXEC_UNITS-1:0]                                branch_accept;
  logic          [NUM_EXEC_UNITS-1:0]                                write_accept;
  logic          [NUM_EXEC_UNITS-1:0]                                record_accept;
  unit_index_t                                                       branch_index;
  logic                                                              branch_any;

  // slot acceptance
  slot_mask_t                                                        slots_writeback_free;
  logic          [NUM_EXEC_UNITS-1:0]                                slots_ok;
  logic          [NUM_EXEC_UNITS-1:0]                                write_eligible;
  unit_index_t                                                       write_priority_q;
  logic          [NUM_EXEC_UNITS-1:0][NUM_EXEC_UNITS-1:0]            precedes;
  logic          [NUM_EXEC_UNITS-1:0]                                write_first;
  unit_index_t                                                       write_first_index;
  logic          [NUM_EXEC_UNITS-1:0][         TAG_W-1:0]            record_tag;
  slot_mask_t                                                        slots_writeback_done;
  logic          [    NUM_SLICES-1:0][     NUM_BANKS-1:0][TAG_W-1:0] slots_writeback_done_tag;

  // retirement in acceptance order per port
  release_t      [NUM_EXEC_UNITS-1:0][  RETIRE_DEPTH-1:0]            retire_record_q;
  slices_t       [NUM_EXEC_UNITS-1:0][  RETIRE_DEPTH-1:0]            retire_pending_q;
  slices_t       [NUM_EXEC_UNITS-1:0][  RETIRE_DEPTH-1:0]            retire_pending_d;
  slices_t       [NUM_EXEC_UNITS-1:0][  RETIRE_DEPTH-1:0]            retire_clear;
  retire_index_t [NUM_EXEC_UNITS-1:0]                                retire_head_q;
  retire_index_t [NUM_EXEC_UNITS-1:0]                                retire_tail_q;
  logic          [NUM_EXEC_UNITS-1:0][RETIRE_COUNT_W-1:0]            retire_count_q;
  logic          [NUM_EXEC_UNITS-1:0]                                retire_free;
  logic          [NUM_EXEC_UNITS-1:0]                                retire;

  logic                                                              idle_warp_error_q;

  // slot queues needed by an arriving record
  always_comb begin
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      skid_push_data[unit].record = writeback_record[unit];
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          skid_push_data[unit].need[slice][bank] = writeback_record[unit].write &&
              !writeback_record[unit].tag.branch &&
              writeback_record[unit].lane_valid[slice*SLICE_LANES+:SLICE_LANES] != '0 &&
              bank_of(
            writeback_record[unit].tag.warp,
            writeback_record[unit].lane_row[slice*SLICE_LANES],
            writeback_record[unit].tag.dst_reg
          ) == BANK_W'(bank);
        end
      end
    end
  end

  // skid buffers
  // ready is registered, so it is set only when a record pushed this cycle still leaves room
  for (genvar unit = 0; unit < NUM_EXEC_UNITS; unit++) begin : g_skid
    logic [SKID_COUNT_W-1:0] count_next;
    logic                    skid_empty;
    logic                    unused_skid_full;

    assign skid_push[unit] = writeback_valid[unit] && skid_ready_q[unit];
    assign skid_valid[unit] = !skid_empty;
    assign skid_head[unit] = skid_entry[unit].record;
    assign skid_need[unit] = skid_entry[unit].need;
    assign count_next = skid_count[unit] + SKID_COUNT_W'(skid_push[unit]) -
        SKID_COUNT_W'(skid_pop[unit]);

    gzws_fifo #(
        .T    (skid_entry_t),
        .DEPTH(SKID_DEPTH)
    ) u_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (skid_push[unit]),
        .push_data(skid_push_data[unit]),
        .pop      (skid_pop[unit]),
        .pop_data (skid_entry[unit]),
        .empty    (skid_empty),
        .full     (unused_skid_full),
        .count    (skid_count[unit])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        skid_ready_q[unit] <= 1'b0;
      end else begin
        skid_ready_q[unit] <= count_next != SKID_COUNT_W'(SKID_DEPTH);
      end
    end
  end

  assign writeback_ready = skid_ready_q;

  // record classes
  always_comb begin
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      record_drop[unit] = skid_valid[unit] && !scoreboard_writeback_owed[skid_head[unit].tag.warp];
      branch_request[unit] = skid_valid[unit] && !record_drop[unit] && skid_head[unit].tag.branch;
      write_request[unit] = skid_valid[unit] && !record_drop[unit] &&
          !skid_head[unit].tag.branch && skid_head[unit].write;
      plain_request[unit] = skid_valid[unit] && !record_drop[unit] &&
          !skid_head[unit].tag.branch && !skid_head[unit].write;
      retire_free[unit] = retire_count_q[unit] != RETIRE_COUNT_W'(RETIRE_DEPTH);
    end
  end

  // branch records
  // branches come from the alu only, the arbiter merely keeps a second one from being lost
  gzws_rr_arbiter #(
      .NUM_REQUESTS(NUM_EXEC_UNITS)
  ) u_branch_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (branch_request & retire_free),
      .advance    (1'b1),
      .grant      (branch_accept),
      .grant_valid(branch_any),
      .grant_index(branch_index)
  );

  assign writeback_reconv_branch_valid = branch_any;
  assign writeback_reconv_branch.warp = skid_head[branch_index].tag.warp;
  assign writeback_reconv_branch.lane_valid = skid_head[branch_index].lane_valid;
  assign writeback_reconv_branch.lane_row = skid_head[branch_index].lane_row;
  assign writeback_reconv_branch.taken = skid_head[branch_index].taken;

  // write records, taken when every slot queue they need has room
  always_comb begin
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      slots_ok[unit] = (skid_need[unit] & ~slots_writeback_free) == '0;
      write_eligible[unit] = write_request[unit] && retire_free[unit] && slots_ok[unit];
      for (int other = 0; other < NUM_EXEC_UNITS; other++) begin
        precedes[other][unit] = unit_index_t'(unit_index_t'(other) - write_priority_q) <
            unit_index_t'(unit_index_t'(unit) - write_priority_q);
      end
    end
  end

  // one writer per slot queue and cycle, in a rotating unit order
  always_comb begin
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      write_accept[unit] = write_eligible[unit];
      for (int other = 0; other < NUM_EXEC_UNITS; other++) begin
        if (precedes[other][unit] && write_eligible[other] &&
            (skid_need[other] & skid_need[unit]) != '0) begin
          write_accept[unit] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    write_first = write_accept;
    write_first_index = '0;
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      for (int other = 0; other < NUM_EXEC_UNITS; other++) begin
        if (precedes[other][unit] && write_accept[other]) begin
          write_first[unit] = 1'b0;
        end
      end
    end
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      if (write_first[unit]) begin
        write_first_index = unit_index_t'(unit);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_priority_q <= '0;
    end else if (write_accept != '0) begin
      write_priority_q <= write_first_index + 1'b1;
    end
  end

  always_comb begin
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      record_tag[unit] = {unit_index_t'(unit), retire_tail_q[unit]};
    end
  end

  gzws_write_slots #(
      .NUM_WARPS (NUM_WARPS),
      .WARP_WIDTH(WARP_WIDTH),
      .NUM_LANES (NUM_LANES),
      .NUM_BANKS (NUM_BANKS),
      .NUM_REGS  (NUM_REGS),
      .VARIANT   (VARIANT),
      .TAG_W     (TAG_W)
  ) u_write_slots (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .writeback_slots_push           (write_accept),
      .writeback_slots_need           (skid_need),
      .writeback_slots_record         (skid_head),
      .writeback_slots_tag            (record_tag),
      .slots_writeback_free           (slots_writeback_free),
      .slots_writeback_done           (slots_writeback_done),
      .slots_writeback_done_tag       (slots_writeback_done_tag),
      .launch_writeback_valid         (launch_writeback_valid),
      .launch_writeback_write         (launch_writeback_write),
      .writeback_launch_ready         (writeback_launch_ready),
      .operand_writeback_bank_urgent  (operand_writeback_bank_urgent),
      .writeback_operand_write_valid  (writeback_operand_write_valid),
      .writeback_operand_write_address(writeback_operand_write_address),
      .writeback_operand_write_data   (writeback_operand_write_data)
  );

  // acceptance
  assign record_accept = write_accept | branch_accept | (plain_request & retire_free);
  assign skid_pop = record_accept | record_drop;
  assign writeback_scoreboard_taken_valid = record_accept;

  always_comb begin
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      writeback_scoreboard_taken_warp[unit] = skid_head[unit].tag.warp;
    end
  end

  // slices still to be written per retirement entry
  always_comb begin
    retire_clear = '0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (slots_writeback_done[slice][bank]) begin
          retire_clear[slots_writeback_done_tag[slice][bank][TAG_W-1-:EXEC_UNIT_W]]
                      [slots_writeback_done_tag[slice][bank][RETIRE_INDEX_W-1:0]][slice] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    retire_pending_d = retire_pending_q & ~retire_clear;
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      if (record_accept[unit]) begin
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          retire_pending_d[unit][retire_tail_q[unit]][slice] =
              write_accept[unit] && skid_need[unit][slice] != '0;
        end
      end
    end
  end

  // a record retires once its writes are done, oldest first
  always_comb begin
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      retire[unit] = retire_count_q[unit] != '0 &&
          retire_pending_q[unit][retire_head_q[unit]] == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_pending_q <= '0;
      retire_head_q <= '0;
      retire_tail_q <= '0;
      retire_count_q <= '0;
    end else begin
      retire_pending_q <= retire_pending_d;
      for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
        if (record_accept[unit]) begin
          retire_tail_q[unit] <= retire_tail_q[unit] + 1'b1;
        end
        if (retire[unit]) begin
          retire_head_q[unit] <= retire_head_q[unit] + 1'b1;
        end
        if (record_accept[unit] != retire[unit]) begin
          retire_count_q[unit] <= record_accept[unit] ? retire_count_q[unit] + 1'b1 :
              retire_count_q[unit] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      if (record_accept[unit]) begin
        retire_record_q[unit][retire_tail_q[unit]].warp <= skid_head[unit].tag.warp;
        retire_record_q[unit][retire_tail_q[unit]].register_index <= skid_head[unit].tag.dst_reg;
        retire_record_q[unit][retire_tail_q[unit]].write <= write_request[unit];
      end
    end
  end

  // releases
  always_comb begin
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      writeback_scoreboard_release_valid[unit] = retire[unit];
      writeback_scoreboard_release[unit] = retire_record_q[unit][retire_head_q[unit]];
    end
  end

  assign writeback_sched_credit_return = retire;

  // record for an idle warp
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_warp_error_q <= 1'b0;
    end else begin
      idle_warp_error_q <= record_drop != '0;
    end
  end

  always_comb begin
    writeback_csr_error = '0;
    writeback_csr_error[ERR_RECORD_IDLE_WARP] = idle_warp_error_q;
  end

endmodule
