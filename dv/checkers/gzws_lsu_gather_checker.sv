module gzws_lsu_gather_checker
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
    input logic clk,
    input logic rst_n,
    // the checker looks at a few fields of each record
    /* verilator lint_off UNUSEDSIGNAL */
    input logic addr_gather_alloc_valid_a,
    input slot_t addr_gather_alloc_slot_a,
    input logic addr_gather_offsets_valid_b,
    input slot_t addr_gather_offsets_slot_b,
    input logic coalesce_gather_done_valid_c,
    input slot_t coalesce_gather_done_slot_c,
    input logic tags_gather_done_valid_t,
    input slot_t tags_gather_done_slot_t,
    input logic data_gather_serve_valid_s,
    input serve_t data_gather_serve_s,
    input logic writeback_valid,
    input logic writeback_ready,
    input writeback_t writeback_record,
    input logic gather_addr_free_valid,
    input slot_t gather_addr_free_slot,
    input logic gather_csr_busy,
    input logic [NUM_SLOTS-1:0] busy_q,
    input slot_entry_t [NUM_SLOTS-1:0] entry_q,
    input lanes_t [NUM_SLOTS-1:0] arrival_q,
    input logic [NUM_SLOTS-1:0] complete_q,
    input logic pick_valid_q,
    input logic [NUM_SLOTS-1:0] pick_q,
    input logic [NUM_SLOTS-1:0] serve_complete,
    input logic [NUM_SLOTS-1:0] done_set
    /* verilator lint_on UNUSEDSIGNAL */
);

  // assertions are disabled by the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */

  localparam int WAIT_W = $clog2(NUM_SLOTS + 1);

  slot_t                                   serve_slot;
  lanes_t                                  serve_lanes;
  // entries are read for one or two fields
  /* verilator lint_off UNUSEDSIGNAL */
  slot_entry_t                             serve_entry;
  slot_entry_t                             tags_done_entry;
  slot_entry_t                             coalesce_done_entry;
  slot_entry_t                             free_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    complete_load_short;
  logic                                    invalid_lane_data;
  logic        [NUM_SLOTS-1:0][WAIT_W-1:0] returns_waited;
  logic                                    waited_too_long;

  assign serve_slot = data_gather_serve_s.target.slot;
  assign serve_lanes = data_gather_serve_s.target.lanes;
  assign serve_entry = entry_q[serve_slot];
  assign tags_done_entry = entry_q[tags_gather_done_slot_t];
  assign coalesce_done_entry = entry_q[coalesce_gather_done_slot_c];
  assign free_entry = entry_q[gather_addr_free_slot];

  always_comb begin
    complete_load_short = 1'b0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (complete_q[slot] && entry_q[slot].op == OP_LOAD &&
          arrival_q[slot] != entry_q[slot].lane_valid) begin
        complete_load_short = 1'b1;
      end
    end
  end

  always_comb begin
    invalid_lane_data = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!writeback_record.lane_valid[lane] && writeback_record.data[lane] != '0) begin
        invalid_lane_data = 1'b1;
      end
    end
  end

  // returns of other slots while a slot is complete
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      returns_waited <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (!complete_q[slot]) begin
          returns_waited[slot] <= '0;
        end else if (gather_addr_free_valid && gather_addr_free_slot != slot_t'(slot) &&
                     returns_waited[slot] != '1) begin
          returns_waited[slot] <= returns_waited[slot] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    waited_too_long = 1'b0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (returns_waited[slot] > WAIT_W'(NUM_SLOTS)) waited_too_long = 1'b1;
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

  // writeback handshake
  a_writeback_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    writeback_valid && !writeback_ready ##1 out_of_reset_q |-> writeback_valid && $stable(
      writeback_record
  ));

  a_record_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    writeback_valid |-> writeback_record.taken == '0 && !invalid_lane_data);

  a_free_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
    gather_addr_free_valid |-> writeback_valid && writeback_ready &&
      writeback_record.tag == free_entry.tag &&
      writeback_record.lane_valid == free_entry.lane_valid);

  // what the neighbours deliver
  a_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    addr_gather_alloc_valid_a |-> !busy_q[addr_gather_alloc_slot_a] ||
      (gather_addr_free_valid && gather_addr_free_slot == addr_gather_alloc_slot_a));

  a_offsets_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    addr_gather_offsets_valid_b |-> busy_q[addr_gather_offsets_slot_b] ||
      (addr_gather_alloc_valid_a && addr_gather_alloc_slot_a == addr_gather_offsets_slot_b));

  a_serve_load_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_gather_serve_valid_s |-> busy_q[serve_slot] && !complete_q[serve_slot] &&
      serve_entry.op == OP_LOAD);

  a_serve_lanes_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_gather_serve_valid_s |-> serve_lanes != '0 && (serve_lanes & ~serve_entry.lane_valid) == '0
      && (serve_lanes & arrival_q[serve_slot]) == '0);

  a_tags_done_store :
  assert property (@(posedge clk) disable iff (!rst_n)
    tags_gather_done_valid_t |-> busy_q[tags_gather_done_slot_t] &&
      !complete_q[tags_gather_done_slot_t] && tags_done_entry.op == OP_STORE);

  a_coalesce_done_no_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    coalesce_gather_done_valid_c |-> busy_q[coalesce_gather_done_slot_c] &&
      !complete_q[coalesce_gather_done_slot_c] &&
      (coalesce_done_entry.op == OP_ILLEGAL || coalesce_done_entry.lane_valid == '0));

  a_completions_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    (serve_complete & done_set) == '0 && !(tags_gather_done_valid_t && coalesce_gather_done_valid_c
      && tags_gather_done_slot_t == coalesce_gather_done_slot_c));

  // slot invariants
  a_complete_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (complete_q & ~busy_q) == '0);

  a_complete_load_arrived :
  assert property (@(posedge clk) disable iff (!rst_n) !complete_load_short);

  a_pick_one_complete :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      pick_q
  ) && pick_valid_q == (pick_q != '0) && (pick_q & ~complete_q) == '0);

  a_free_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    gather_addr_free_valid |-> !complete_q[gather_addr_free_slot] && busy_q[gather_addr_free_slot]);

  a_busy_flag :
  assert property (@(posedge clk) disable iff (!rst_n) gather_csr_busy == (busy_q != '0));

  // progress
  a_pick_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    !pick_valid_q && complete_q != '0 ##1 out_of_reset_q |-> pick_valid_q);

  a_pick_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid_q && !writeback_valid ##1 out_of_reset_q |-> writeback_valid);

  // round-robin return, so a complete slot waits for at most NUM_SLOTS other returns, one
  // of them the record already in the writeback register
  a_round_robin_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !waited_too_long);

  // completions meeting in one cycle
  c_load_and_store :
  cover property (@(posedge clk) disable iff (!rst_n)
    serve_complete != '0 && tags_gather_done_valid_t);

  c_three_completions :
  cover property (@(posedge clk) disable iff (!rst_n)
    serve_complete != '0 && tags_gather_done_valid_t && coalesce_gather_done_valid_c);

  c_return_every_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) gather_addr_free_valid [* 8]);

  c_record_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    writeback_valid && !writeback_ready && pick_valid_q ##1 writeback_ready);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gzws_lsu_gather gzws_lsu_gather_checker #(
    .NUM_WARPS   (NUM_WARPS),
    .WARP_WIDTH  (WARP_WIDTH),
    .NUM_LANES   (NUM_LANES),
    .NUM_REGS    (NUM_REGS),
    .L1_SETS     (L1_SETS),
    .L1_WAYS     (L1_WAYS),
    .NUM_MSHRS   (NUM_MSHRS),
    .MSHR_TARGETS(MSHR_TARGETS),
    .NUM_SLOTS   (NUM_SLOTS)
) u_gather_checker (.*);
