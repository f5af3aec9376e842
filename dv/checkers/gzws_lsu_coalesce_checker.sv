module gzws_lsu_coalesce_checker
  import gzws_pkg::*;
  import gzws_lsu_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_REGS,
    parameter int L1_SETS,
    parameter int L1_WAYS,
    parameter int NUM_MSHRS,
    parameter int MSHR_TARGETS,
    parameter int NUM_SLOTS,
    `include "gzws_types.svh",
    `include "gzws_lsu_types.svh"
) (
    input logic         clk,
    input logic         rst_n,
    input logic         addr_coalesce_valid_b,
    input lsu_subwarp_t addr_coalesce_subwarp_b,
    input logic         coalesce_addr_ready_b,
    input logic         coalesce_tags_valid_c,
    input access_t      coalesce_tags_access_c,
    input logic         tags_coalesce_ready,
    input logic         coalesce_gather_done_valid_c,
    input slot_t        coalesce_gather_done_slot_c,
    input logic         coalesce_csr_illegal,
    input logic         subwarp_valid_c_q,
    input lanes_t       remaining_c_q
);

  // the sub-warp as it came from B, and the lanes its accesses have carried so far
  lsu_subwarp_t held_q;
  lanes_t       served_q;
  logic         take;
  logic         fire;
  logic         retire;
  lanes_t       lowest_remaining;
  lanes_t       same_line;
  lanes_t       word_mask;
  logic         words_from_lanes;

  assign take = addr_coalesce_valid_b && coalesce_addr_ready_b;
  assign fire = coalesce_tags_valid_c && tags_coalesce_ready;
  assign retire = held_q.op == OP_ILLEGAL || held_q.lane_valid == '0;
  assign lowest_remaining = remaining_c_q & (~remaining_c_q + 1'b1);

  always_ff @(posedge clk) begin
    if (take) begin
      held_q <= addr_coalesce_subwarp_b;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      served_q <= '0;
    end else if (take) begin
      served_q <= '0;
    end else if (fire) begin
      served_q <= served_q | coalesce_tags_access_c.lanes;
    end
  end

  // expected line grouping and store words, from the held sub-warp
  always_comb begin
    same_line = '0;
    word_mask = '0;
    words_from_lanes = 1'b1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      same_line[lane] = held_q.lane_line[lane] == coalesce_tags_access_c.line;
      if (coalesce_tags_access_c.lanes[lane] && held_q.op == OP_STORE) begin
        word_mask[held_q.lane_offset[lane]] = 1'b1;
      end
    end
    for (int word = 0; word < NUM_LANES; word++) begin
      logic found;
      found = !coalesce_tags_access_c.word_mask[word];
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (coalesce_tags_access_c.lanes[lane] && held_q.lane_offset[lane] == offset_t'(word) &&
            held_q.store_data[lane] == coalesce_tags_access_c.words[word]) begin
          found = 1'b1;
        end
      end
      words_from_lanes &= found;
    end
  end

  // Set at the first edge after a reset, however short. Verilator does not always disable a
  // property at an edge inside a reset that began within the cycle, so every property that
  // looks back across a reset is gated by this flop.
  logic out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // handshakes
  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    coalesce_tags_valid_c && !tags_coalesce_ready ##1 out_of_reset_q |-> coalesce_tags_valid_c && $stable(
      coalesce_tags_access_c
  ));

  a_ready_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    !subwarp_valid_c_q |-> coalesce_addr_ready_b);

  a_no_gap_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    fire && coalesce_tags_access_c.last |-> coalesce_addr_ready_b);

  a_ready_only_on_leave :
  assert property (@(posedge clk) disable iff (!rst_n)
    subwarp_valid_c_q && coalesce_addr_ready_b |-> coalesce_gather_done_valid_c
    || (fire && coalesce_tags_access_c.last));

  // line accesses
  a_access_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    coalesce_tags_valid_c |-> coalesce_tags_access_c.slot == held_q.slot
    && coalesce_tags_access_c.write == (held_q.op == OP_STORE) && !retire);

  a_access_led_by_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
    coalesce_tags_valid_c |-> (coalesce_tags_access_c.lanes & lowest_remaining) != '0);

  a_access_joins_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    coalesce_tags_valid_c |-> coalesce_tags_access_c.lanes == (remaining_c_q & same_line));

  a_remaining_unserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    subwarp_valid_c_q && !retire |-> (remaining_c_q | served_q) == held_q.lane_valid
    && (remaining_c_q & served_q) == '0);

  a_last_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    coalesce_tags_valid_c |-> coalesce_tags_access_c.last == (
      (remaining_c_q & ~coalesce_tags_access_c.lanes) == '0));

  a_store_words :
  assert property (@(posedge clk) disable iff (!rst_n)
    coalesce_tags_valid_c |-> coalesce_tags_access_c.word_mask == word_mask && words_from_lanes);

  a_load_words_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    coalesce_tags_valid_c && !coalesce_tags_access_c.write |-> coalesce_tags_access_c.words == '0);

  // retirement without an access
  a_done_for_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
    coalesce_gather_done_valid_c == (subwarp_valid_c_q && retire));

  a_done_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    coalesce_gather_done_valid_c |-> coalesce_gather_done_slot_c == held_q.slot
    && coalesce_addr_ready_b);

  a_illegal_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    coalesce_csr_illegal == (coalesce_gather_done_valid_c && held_q.op == OP_ILLEGAL));

  c_multi_access :
  cover property (@(posedge clk) disable iff (!rst_n) fire && !coalesce_tags_access_c.last);

  c_take_after_last :
  cover property (@(posedge clk) disable iff (!rst_n) fire && coalesce_tags_access_c.last && take);

  c_shared_word :
  cover property (@(posedge clk) disable iff (!rst_n)
    fire && coalesce_tags_access_c.write && $countones(
      coalesce_tags_access_c.lanes
  ) > $countones(
      coalesce_tags_access_c.word_mask
  ));

endmodule

bind gzws_lsu_coalesce gzws_lsu_coalesce_checker #(
    .NUM_WARPS   (NUM_WARPS),
    .WARP_WIDTH  (WARP_WIDTH),
    .NUM_LANES   (NUM_LANES),
    .NUM_REGS    (NUM_REGS),
    .L1_SETS     (L1_SETS),
    .L1_WAYS     (L1_WAYS),
    .NUM_MSHRS   (NUM_MSHRS),
    .MSHR_TARGETS(MSHR_TARGETS),
    .NUM_SLOTS   (NUM_SLOTS)
) u_coalesce_checker (.*);
