// the assertions sample the asynchronous reset on the clock, as intended
/* verilator lint_off SYNCASYNCNET */
module gzws_write_slots_checker
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_BANKS,
    parameter int NUM_REGS,
    parameter variant_e VARIANT,
    localparam int NUM_SLICES = (VARIANT == VARIANT_C) ? NUM_LANES : 1,
    localparam int SLICE_LANES = NUM_LANES / NUM_SLICES,
    localparam int SLOT_COUNT_W = $clog2(WRITE_SLOT_DEPTH + 1),
    `include "gzws_bank_sizes.svh"
    `include "gzws_types.svh"
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_SLICES-1:0][NUM_BANKS-1:0] slot_push,
    input logic [NUM_SLICES-1:0][NUM_BANKS-1:0] slot_fire,
    input logic [NUM_SLICES-1:0][NUM_BANKS-1:0] slot_empty,
    input logic [NUM_SLICES-1:0][NUM_BANKS-1:0] slot_full,
    input logic [NUM_SLICES-1:0][NUM_BANKS-1:0] slot_urgent,
    input logic [NUM_SLICES-1:0][NUM_BANKS-1:0][SLOT_COUNT_W-1:0] slot_count,
    input logic launch_writeback_valid,
    input launch_write_t launch_writeback_write,
    input logic writeback_launch_ready,
    input logic [NUM_LANES-1:0][NUM_BANKS-1:0] operand_writeback_bank_urgent,
    input logic [NUM_LANES-1:0][NUM_BANKS-1:0] writeback_operand_write_valid,
    input logic [NUM_LANES-1:0][NUM_BANKS-1:0][BANK_ADDR_W-1:0] writeback_operand_write_address,
    input data_t [NUM_LANES-1:0][NUM_BANKS-1:0] writeback_operand_write_data,
    input lanes_t launch_lanes_done_q,
    input lanes_t launch_lane_take
);

  int occupancy[NUM_SLICES][NUM_BANKS];
  int launch_wait;
  int launch_bank;
  lanes_t launch_lane_urgent;
  lanes_t launch_lane_busy;
  lanes_t launch_lane_written;
  lanes_t launch_lane_alone;
  logic slots_within_depth;
  logic slot_push_room;

  `include "gzws_bank_of.svh"
  `include "gzws_bank_address.svh"

  assign launch_bank = int'(bank_of(
      launch_writeback_write.warp, launch_writeback_write.row, launch_writeback_write.register_index
  ));

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      launch_lane_urgent[lane] = operand_writeback_bank_urgent[lane][launch_bank];
      launch_lane_busy[lane] = occupancy[lane/SLICE_LANES][launch_bank] != 0;
      launch_lane_alone[lane] = !slot_fire[lane/SLICE_LANES][launch_bank];
      launch_lane_written[lane] = writeback_operand_write_valid[lane][launch_bank] &&
          writeback_operand_write_address[lane][launch_bank] == bank_address(
        launch_writeback_write.warp,
        launch_writeback_write.row,
        launch_writeback_write.register_index
      ) && writeback_operand_write_data[lane][launch_bank] == launch_writeback_write.data[lane];
    end
  end

  // occupancy kept from the pushes and writes, and the cycles a launch write has waited
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (occupancy[slice, bank]) occupancy[slice][bank] = 0;
      launch_wait = 0;
    end else begin
      foreach (occupancy[slice, bank]) begin
        occupancy[slice][bank] += int'(slot_push[slice][bank]) - int'(slot_fire[slice][bank]);
      end
      launch_wait = (launch_writeback_valid && !writeback_launch_ready) ? launch_wait + 1 : 0;
    end
  end

  always_comb begin
    slots_within_depth = 1'b1;
    slot_push_room = 1'b1;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (occupancy[slice][bank] > WRITE_SLOT_DEPTH || occupancy[slice][bank] < 0 ||
            int'(slot_count[slice][bank]) != occupancy[slice][bank]) begin
          slots_within_depth = 1'b0;
        end
        if (slot_push[slice][bank] && slot_full[slice][bank]) begin
          slot_push_room = 1'b0;
        end
      end
    end
  end

  // slot occupancy
  a_slots_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) slots_within_depth)
  else $error("write slot occupancy outside 0 to WRITE_SLOT_DEPTH");

  a_slot_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) slot_push_room)
  else $error("record pushed into a full slot queue");

  a_fire_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_fire & slot_empty) == '0)
  else $error("slot write from an empty queue");

  // bank writes
  a_no_urgent_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (writeback_operand_write_valid & operand_writeback_bank_urgent) == '0)
  else $error("write to a bank held by an urgent read");

  a_slot_held_only_by_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      (~slot_empty & ~slot_fire & ~slot_urgent) == '0 ||
      (launch_writeback_valid && launch_wait >= LAUNCH_WAIT_LIMIT))
  else $error("slot write held without an urgent read or an overdue launch write");

  // launch writes, each lane written once, alone on its bank
  a_launch_lane_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (launch_lane_take & ~(launch_lane_written & launch_lane_alone)) == '0)
  else $error("launch lane write wrong or shared with a slot write");

  a_launch_lane_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (launch_lane_take & launch_lanes_done_q) == '0)
  else $error("launch lane written twice");

  a_launch_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      writeback_launch_ready |-> launch_writeback_valid &&
      (launch_lanes_done_q | launch_lane_take) == '1)
  else $error("launch write taken with lanes unwritten");

  a_launch_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch_wait < LAUNCH_WAIT_LIMIT |-> (launch_lane_take & launch_lane_busy) == '0)
  else $error("launch write ahead of slot writes before its wait limit");

  a_launch_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch_writeback_valid && launch_wait >= LAUNCH_WAIT_LIMIT |->
      (~launch_lanes_done_q & ~launch_lane_urgent & ~launch_lane_take) == '0)
  else $error("launch write held past LAUNCH_WAIT_LIMIT without an urgent read");

  // test plan cover points
  c_urgent_read_holds_write :
  cover property (@(posedge clk) disable iff (!rst_n) (~slot_empty & slot_urgent) != '0);

  c_launch_write_overdue :
  cover property (@(posedge clk) disable iff (!rst_n)
      launch_wait >= LAUNCH_WAIT_LIMIT && (launch_lane_take & launch_lane_busy) != '0);

endmodule

bind gzws_write_slots gzws_write_slots_checker #(
    .NUM_WARPS (NUM_WARPS),
    .WARP_WIDTH(WARP_WIDTH),
    .NUM_LANES (NUM_LANES),
    .NUM_BANKS (NUM_BANKS),
    .NUM_REGS  (NUM_REGS),
    .VARIANT   (VARIANT)
) u_write_slots_checker (.*);
