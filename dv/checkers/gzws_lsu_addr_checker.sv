module gzws_lsu_addr_checker
  import gzws_pkg::*;
  import gzws_lsu_pkg::*;
#(
    parameter  int NUM_WARPS,
    parameter  int WARP_WIDTH,
    parameter  int NUM_LANES,
    parameter  int NUM_REGS,
    parameter  int L1_SETS,
    parameter  int L1_WAYS,
    parameter  int NUM_MSHRS,
    parameter  int MSHR_TARGETS,
    parameter  int NUM_SLOTS,
    `include "gzws_types.svh",
    `include "gzws_lsu_types.svh",
    localparam int FREE_COUNT_W = $clog2(NUM_SLOTS + 1)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            dispatch_valid,
    input logic                            dispatch_ready,
    input logic                            csr_addr_hold,
    input logic                            addr_gather_alloc_valid_a,
    input slot_t                           addr_gather_alloc_slot_a,
    input logic                            addr_gather_offsets_valid_b,
    input slot_t                           addr_gather_offsets_slot_b,
    input logic                            addr_coalesce_valid_b,
    input lsu_subwarp_t                    addr_coalesce_subwarp_b,
    input logic                            coalesce_addr_ready_b,
    input logic                            gather_addr_free_valid,
    input slot_t                           gather_addr_free_slot,
    input logic                            addr_csr_accept_valid,
    input logic                            addr_csr_busy,
    input logic                            buffer_push,
    input logic                            buffer_pop,
    input logic                            buffer_empty,
    input logic                            buffer_full,
    input logic         [             1:0] buffer_count,
    input logic         [   NUM_SLOTS-1:0] slot_free_q,
    input logic         [FREE_COUNT_W-1:0] slot_free_count_q,
    input slot_t                           slot_pick_q,
    input logic                            slot_return_valid_q,
    input slot_t                           slot_return_slot_q
);

  typedef logic [NUM_SLOTS-1:0] slots_t;

  // slots handed to the gather unit and not yet returned
  slots_t owned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      owned_q <= (owned_q | (addr_gather_alloc_valid_a ? slots_t'(1) << addr_gather_alloc_slot_a : '0))
          & ~(gather_addr_free_valid ? slots_t'(1) << gather_addr_free_slot : '0);
    end
  end

  // Set at the first edge after a reset, however short. Verilator does not always disable a
  // property at an edge inside a reset that began within the cycle, so every property that
  // looks back across a reset is gated by this flop rather than by $past(rst_n).
  logic out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // input buffer
  a_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_push |-> !buffer_full);

  a_ready_leaves_room :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_ready |-> buffer_count <= 2'd1);

  a_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q |-> dispatch_ready == (!$past(
      csr_addr_hold
  ) && buffer_count <= 2'd1 && slot_free_count_q > FREE_COUNT_W'(buffer_count)));

  a_ready_low_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !out_of_reset_q |-> !dispatch_ready);

  a_head_leaves_when_possible :
  assert property (@(posedge clk) disable iff (!rst_n)
    addr_gather_alloc_valid_a == (!buffer_empty && (!addr_coalesce_valid_b || coalesce_addr_ready_b)));

  a_pop_is_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_pop == addr_gather_alloc_valid_a);

  // slot pool
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(slot_free_count_q) == $countones(
      slot_free_q
  ));

  a_buffer_backed_by_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(slot_free_count_q) >= int'(buffer_count));

  a_pick_lowest_free :
  assert property (@(posedge clk) disable iff (!rst_n) slot_free_q != '0 |-> slot_free_q[slot_pick_q]
    && (slot_free_q & ((slots_t'(1) << slot_pick_q) - 1'b1)) == '0);

  a_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    addr_gather_alloc_valid_a |-> slot_free_q[addr_gather_alloc_slot_a]
    && !owned_q[addr_gather_alloc_slot_a]);

  a_return_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    gather_addr_free_valid |-> owned_q[gather_addr_free_slot]);

  a_returned_not_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_return_valid_q |-> !slot_free_q[slot_return_slot_q]);

  a_slots_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      owned_q
  ) + int'(slot_free_count_q) + int'(slot_return_valid_q) == NUM_SLOTS);

  a_owned_not_free :
  assert property (@(posedge clk) disable iff (!rst_n) (owned_q & slot_free_q) == '0);

  // address register
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    addr_coalesce_valid_b && !coalesce_addr_ready_b ##1 out_of_reset_q |-> addr_coalesce_valid_b && $stable(
      addr_coalesce_subwarp_b
  ));

  a_alloc_into_b :
  assert property (@(posedge clk) disable iff (!rst_n)
    addr_gather_alloc_valid_a ##1 out_of_reset_q |-> addr_coalesce_valid_b && addr_coalesce_subwarp_b.slot == $past(
      addr_gather_alloc_slot_a
  ));

  a_offsets_once :
  assert property (@(posedge clk) disable iff (!rst_n) addr_gather_offsets_valid_b == $past(
      addr_gather_alloc_valid_a
  ));

  a_offsets_of_b :
  assert property (@(posedge clk) disable iff (!rst_n)
    addr_gather_offsets_valid_b |-> addr_coalesce_valid_b
    && addr_gather_offsets_slot_b == addr_coalesce_subwarp_b.slot);

  a_b_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    addr_coalesce_valid_b |-> owned_q[addr_coalesce_subwarp_b.slot]);

  // status
  a_accept_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q |-> addr_csr_accept_valid == $past(
      dispatch_valid && dispatch_ready
  ));

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    addr_csr_busy == (!buffer_empty || addr_coalesce_valid_b));

  c_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) buffer_full);

  c_ready_low_for_slots :
  cover property (@(posedge clk) disable iff (!rst_n) out_of_reset_q && !dispatch_ready && !$past(
      csr_addr_hold
  ) && buffer_count == 2'd0);

  c_return_and_alloc :
  cover property (@(posedge clk) disable iff (!rst_n)
    gather_addr_free_valid && addr_gather_alloc_valid_a);

endmodule

bind gzws_lsu_addr gzws_lsu_addr_checker #(
    .NUM_WARPS   (NUM_WARPS),
    .WARP_WIDTH  (WARP_WIDTH),
    .NUM_LANES   (NUM_LANES),
    .NUM_REGS    (NUM_REGS),
    .L1_SETS     (L1_SETS),
    .L1_WAYS     (L1_WAYS),
    .NUM_MSHRS   (NUM_MSHRS),
    .MSHR_TARGETS(MSHR_TARGETS),
    .NUM_SLOTS   (NUM_SLOTS)
) u_addr_checker (.*);
