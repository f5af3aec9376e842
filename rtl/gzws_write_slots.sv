module gzws_write_slots
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_BANKS,
    parameter int NUM_REGS,
    parameter variant_e VARIANT,
    parameter int TAG_W,
    localparam int NUM_SLICES = (VARIANT == VARIANT_C) ? NUM_LANES : 1,
    localparam int SLICE_LANES = NUM_LANES / NUM_SLICES,
    `include "gzws_bank_sizes.svh"
    `include "gzws_types.svh"
) (
    input logic clk,
    input logic rst_n,

    // records taken into the slots, at most one per slot queue and cycle
    input logic [NUM_EXEC_UNITS-1:0] writeback_slots_push,
    input logic [NUM_EXEC_UNITS-1:0][NUM_SLICES-1:0][NUM_BANKS-1:0] writeback_slots_need,
    // the slots keep the warp, register, lanes, rows and data of a record
    /* verilator lint_off UNUSEDSIGNAL */
    input writeback_t [NUM_EXEC_UNITS-1:0] writeback_slots_record,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_EXEC_UNITS-1:0][TAG_W-1:0] writeback_slots_tag,
    output logic [NUM_SLICES-1:0][NUM_BANKS-1:0] slots_writeback_free,

    // writes performed in this cycle
    output logic [NUM_SLICES-1:0][NUM_BANKS-1:0] slots_writeback_done,
    output logic [NUM_SLICES-1:0][NUM_BANKS-1:0][TAG_W-1:0] slots_writeback_done_tag,

    // launch register writes
    input logic launch_writeback_valid,
    input launch_write_t launch_writeback_write,
    output logic writeback_launch_ready,

    // register banks
    input logic [NUM_LANES-1:0][NUM_BANKS-1:0] operand_writeback_bank_urgent,
    output logic [NUM_LANES-1:0][NUM_BANKS-1:0] writeback_operand_write_valid,
    output logic [NUM_LANES-1:0][NUM_BANKS-1:0][BANK_ADDR_W-1:0] writeback_operand_write_address,
    output data_t [NUM_LANES-1:0][NUM_BANKS-1:0] writeback_operand_write_data
);

  localparam int SLOT_COUNT_W = $clog2(WRITE_SLOT_DEPTH + 1);
  localparam int LAUNCH_WAIT_W = $clog2(LAUNCH_WAIT_LIMIT + 1);
  localparam logic [LAUNCH_WAIT_W-1:0] LAUNCH_OVERDUE = LAUNCH_WAIT_W'(LAUNCH_WAIT_LIMIT);

  typedef logic [BANK_W-1:0] bank_t;

  `include "gzws_bank_of.svh"
  `include "gzws_bank_address.svh"

  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    logic [BANK_ADDR_W-1:0]  address;
    logic [SLICE_LANES-1:0]  lanes;
    data_t [SLICE_LANES-1:0] data;
  } slot_t;

  slot_t [NUM_EXEC_UNITS-1:0][NUM_SLICES-1:0] record_slot;
  logic [NUM_SLICES-1:0][NUM_BANKS-1:0] slot_push;
  slot_t [NUM_SLICES-1:0][NUM_BANKS-1:0] slot_push_data;
  logic [NUM_SLICES-1:0][NUM_BANKS-1:0] slot_empty;
  logic [NUM_SLICES-1:0][NUM_BANKS-1:0] slot_full;
  // occupancy is read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_SLICES-1:0][NUM_BANKS-1:0][SLOT_COUNT_W-1:0] slot_count;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_t [NUM_SLICES-1:0][NUM_BANKS-1:0] slot_head;
  logic [NUM_SLICES-1:0][NUM_BANKS-1:0] slot_urgent;
  logic [NUM_SLICES-1:0][NUM_BANKS-1:0] slot_fire;

  logic [NUM_SLICES-1:0][NUM_BANKS-1:0] launch_hold;
  logic [LAUNCH_WAIT_W-1:0] launch_wait_q;
  logic launch_overdue;
  bank_t launch_bank;
  logic [BANK_ADDR_W-1:0] launch_address;
  lanes_t launch_lanes_done_q;
  lanes_t launch_lane_take;
  logic launch_complete;

  // slot entries of each record, one per slice
  always_comb begin
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        record_slot[unit][slice].tag = writeback_slots_tag[unit];
        record_slot[unit][slice].address = bank_address(
          writeback_slots_record[unit].tag.warp,
          writeback_slots_record[unit].lane_row[slice*SLICE_LANES],
          writeback_slots_record[unit].tag.dst_reg
        );
        record_slot[unit][slice].lanes =
            writeback_slots_record[unit].lane_valid[slice*SLICE_LANES+:SLICE_LANES];
        record_slot[unit][slice].data =
            writeback_slots_record[unit].data[slice*SLICE_LANES+:SLICE_LANES];
      end
    end
  end

  // writers into each slot queue
  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        slot_push[slice][bank] = 1'b0;
        slot_push_data[slice][bank] = '0;
        for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
          if (writeback_slots_push[unit] && writeback_slots_need[unit][slice][bank]) begin
            slot_push[slice][bank] = 1'b1;
            slot_push_data[slice][bank] = slot_push_data[slice][bank] | record_slot[unit][slice];
          end
        end
      end
    end
  end

  // slot queues
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      gzws_fifo #(
          .T    (slot_t),
          .DEPTH(WRITE_SLOT_DEPTH)
      ) u_slots (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (slot_push[slice][bank]),
          .push_data(slot_push_data[slice][bank]),
          .pop      (slot_fire[slice][bank]),
          .pop_data (slot_head[slice][bank]),
          .empty    (slot_empty[slice][bank]),
          .full     (slot_full[slice][bank]),
          .count    (slot_count[slice][bank])
      );
    end
  end

  // free slots come from the registered counts only
  assign slots_writeback_free = ~slot_full;

  // urgent reads on the lanes of each slot head
  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        slot_urgent[slice][bank] = 1'b0;
        for (int index = 0; index < SLICE_LANES; index++) begin
          if (operand_writeback_bank_urgent[slice*SLICE_LANES+index][bank] &&
              slot_head[slice][bank].lanes[index]) begin
            slot_urgent[slice][bank] = 1'b1;
          end
        end
      end
    end
  end

  // Launch write, lane by lane on a bank whose slots in that lane are empty until it is
  // overdue. A whole-row write would wait in build C for all sixteen lanes to be free at
  // once, which under steady writeback almost never happens before the wait limit.
  assign launch_bank = bank_of(
      launch_writeback_write.warp, launch_writeback_write.row, launch_writeback_write.register_index
  );
  assign launch_address = bank_address(
      launch_writeback_write.warp, launch_writeback_write.row, launch_writeback_write.register_index
  );
  assign launch_overdue = launch_wait_q == LAUNCH_OVERDUE;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      launch_lane_take[lane] = launch_writeback_valid && !launch_lanes_done_q[lane] &&
          !operand_writeback_bank_urgent[lane][launch_bank] &&
          (launch_overdue || slot_empty[lane/SLICE_LANES][launch_bank]);
    end
  end

  assign launch_complete = launch_writeback_valid && (launch_lanes_done_q | launch_lane_take) == '1;
  assign writeback_launch_ready = launch_complete;

  always_comb begin
    launch_hold = '0;
    if (launch_writeback_valid && launch_overdue) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        launch_hold[slice][launch_bank] = launch_lane_take[slice*SLICE_LANES+:SLICE_LANES] != '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_wait_q <= '0;
      launch_lanes_done_q <= '0;
    end else begin
      if (!launch_writeback_valid || launch_complete) begin
        launch_wait_q <= '0;
      end else if (!launch_overdue) begin
        launch_wait_q <= launch_wait_q + 1'b1;
      end
      if (launch_complete) begin
        launch_lanes_done_q <= '0;
      end else if (launch_writeback_valid) begin
        launch_lanes_done_q <= launch_lanes_done_q | launch_lane_take;
      end
    end
  end

  // each bank drains its own slots: urgent read, then an overdue launch write, then slot writes
  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        slot_fire[slice][bank] = !slot_empty[slice][bank] && !slot_urgent[slice][bank] &&
            !launch_hold[slice][bank];
      end
    end
  end

  assign slots_writeback_done = slot_fire;

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        slots_writeback_done_tag[slice][bank] = slot_head[slice][bank].tag;
      end
    end
  end

  // bank write ports
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (launch_lane_take[lane] && launch_bank == bank_t'(bank)) begin
          writeback_operand_write_valid[lane][bank] = 1'b1;
          writeback_operand_write_address[lane][bank] = launch_address;
          writeback_operand_write_data[lane][bank] = launch_writeback_write.data[lane];
        end else begin
          writeback_operand_write_valid[lane][bank] =
              slot_fire[lane/SLICE_LANES][bank] &&
              slot_head[lane/SLICE_LANES][bank].lanes[lane%SLICE_LANES];
          writeback_operand_write_address[lane][bank] = slot_head[lane/SLICE_LANES][bank].address;
          writeback_operand_write_data[lane][bank] =
              slot_head[lane/SLICE_LANES][bank].data[lane%SLICE_LANES];
        end
      end
    end
  end

endmodule
