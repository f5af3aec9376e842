module gzws_lsu_gather
  import gzws_pkg::*;
  import gzws_lsu_pkg::*;
#(
    parameter int NUM_WARPS = BUILD_R.num_warps,
    parameter int WARP_WIDTH = BUILD_R.warp_width,
    parameter int NUM_LANES = BUILD_R.num_lanes,
    parameter int NUM_REGS = BUILD_R.num_regs,
    parameter int L1_SETS = 64,
    parameter int L1_WAYS = 4,
    parameter int NUM_MSHRS = 32,
    parameter int MSHR_TARGETS = 8,
    parameter int NUM_SLOTS = 64,
    `include "gzws_types.svh",
    `include "gzws_lsu_types.svh"
) (
    input logic clk,
    input logic rst_n,

    // slot allocation and word offsets
    input logic          addr_gather_alloc_valid_a,
    input slot_t         addr_gather_alloc_slot_a,
    input slot_entry_t   addr_gather_alloc_entry_a,
    input logic          addr_gather_offsets_valid_b,
    input slot_t         addr_gather_offsets_slot_b,
    input lane_offsets_t addr_gather_offsets_b,

    // completions and served lanes
    input logic   coalesce_gather_done_valid_c,
    input slot_t  coalesce_gather_done_slot_c,
    input logic   tags_gather_done_valid_t,
    input slot_t  tags_gather_done_slot_t,
    input logic   data_gather_serve_valid_s,
    input serve_t data_gather_serve_s,

    // records to the issue stage
    output logic       writeback_valid,
    input  logic       writeback_ready,
    output writeback_t writeback_record,

    output logic  gather_addr_free_valid,
    output slot_t gather_addr_free_slot,
    output logic  gather_csr_busy
);

  typedef logic [NUM_SLOTS-1:0] slots_t;

  // bit i set when any bit from 0 to i is set
  function automatic slots_t prefix_or(slots_t bits);
    slots_t result;
    result = bits;
    for (int span = 1; span < NUM_SLOTS; span = span * 2) begin
      result = result | (result << span);
    end
    return result;
  endfunction

  function automatic slots_t lowest(slots_t bits);
    return bits & ~(prefix_or(bits) << 1);
  endfunction

  // slot storage
  slots_t                        busy_q;
  slot_entry_t   [NUM_SLOTS-1:0] entry_q;
  lane_offsets_t [NUM_SLOTS-1:0] offsets_q;
  lanes_t        [NUM_SLOTS-1:0] arrival_q;
  lane_data_t    [NUM_SLOTS-1:0] data_q;
  slots_t                        complete_q;

  // return pick and writeback register
  logic                          pick_valid_q;
  slots_t                        pick_q;
  slots_t                        last_pick_q;
  logic                          writeback_valid_q;
  writeback_t                    writeback_record_q;
  slot_t                         writeback_slot_q;
  logic                          returned;
  slots_t                        returned_slots;

  slots_t                        alloc_hit;
  slots_t                        offsets_hit;
  slots_t                        serve_hit;
  slots_t                        serve_complete;
  slots_t                        done_set;
  target_t                       serve_target;
  lane_offsets_t                 serve_offsets;
  lane_data_t                    serve_words;
  slots_t                        candidates;
  slots_t                        above_last;
  slots_t                        masked_candidates;
  slots_t                        grant;
  logic                          pick_load;
  logic                          leaving;
  slots_t                        leaving_slots;
  writeback_t    [NUM_SLOTS-1:0] slot_record;
  writeback_t                    pick_record;
  slot_t                         pick_index;

  // slot decodes
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      alloc_hit[slot] = addr_gather_alloc_valid_a && addr_gather_alloc_slot_a == slot_t'(slot);
      offsets_hit[slot] = addr_gather_offsets_valid_b &&
          addr_gather_offsets_slot_b == slot_t'(slot);
      serve_hit[slot] = data_gather_serve_valid_s && serve_target.slot == slot_t'(slot);
      done_set[slot] =
          (coalesce_gather_done_valid_c && coalesce_gather_done_slot_c == slot_t'(slot)) ||
          (tags_gather_done_valid_t && tags_gather_done_slot_t == slot_t'(slot));
    end
  end

  // lane select of S
  assign serve_target  = data_gather_serve_s.target;
  assign serve_offsets = offsets_q[serve_target.slot];

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      serve_words[lane] = data_gather_serve_s.line_data[serve_offsets[lane]];
    end
  end

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      serve_complete[slot] = serve_hit[slot] &&
          (entry_q[slot].lane_valid & ~arrival_q[slot] & ~serve_target.lanes) == '0;
    end
  end

  // The pick for R is made at the end of the cycle before R, from the complete bits as they
  // will be at the start of R, so a load completing in S returns in the next cycle without a
  // 64-way arbitration in front of the row read. Completions from T and C join a cycle later
  // through complete_q, which keeps T's late pulse off this path.
  assign leaving = pick_valid_q && (!writeback_valid_q || writeback_ready);
  assign leaving_slots = leaving ? pick_q : '0;
  assign pick_load = !pick_valid_q || leaving;
  assign candidates = (complete_q | serve_complete) & ~pick_q;
  assign above_last = prefix_or(last_pick_q) << 1;
  assign masked_candidates = candidates & above_last;
  assign grant = (masked_candidates != '0) ? lowest(masked_candidates) : lowest(candidates);

  // a slot stays busy until the issue stage takes its record
  assign returned = writeback_valid_q && writeback_ready;
  assign returned_slots = returned ? slots_t'(1) << writeback_slot_q : '0;

  // slot rows, lanes that never arrived read as zero
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_record[slot].tag = entry_q[slot].tag;
      slot_record[slot].lane_valid = entry_q[slot].lane_valid;
      slot_record[slot].lane_row = entry_q[slot].lane_row;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        slot_record[slot].data[lane] = arrival_q[slot][lane] ? data_q[slot][lane] : '0;
      end
      slot_record[slot].write = entry_q[slot].op != OP_STORE && entry_q[slot].tag.dst_valid;
      slot_record[slot].taken = '0;
    end
  end

  // row read of R, one-hot
  always_comb begin
    pick_record = '0;
    pick_index  = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (pick_q[slot]) begin
        pick_record = pick_record | slot_record[slot];
        pick_index  = pick_index | slot_t'(slot);
      end
    end
  end

  // slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q     <= '0;
      complete_q <= '0;
      arrival_q  <= '0;
    end else begin
      busy_q     <= (busy_q & ~returned_slots) | alloc_hit;
      complete_q <= (complete_q | serve_complete | done_set) & ~leaving_slots;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (alloc_hit[slot]) begin
          arrival_q[slot] <= '0;
        end else if (serve_hit[slot]) begin
          arrival_q[slot] <= arrival_q[slot] | serve_target.lanes;
        end
      end
    end
  end

  // slot fields, no reset needed
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (alloc_hit[slot]) begin
        entry_q[slot] <= addr_gather_alloc_entry_a;
      end
      if (offsets_hit[slot]) begin
        offsets_q[slot] <= addr_gather_offsets_b;
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (serve_hit[slot] && serve_target.lanes[lane]) begin
          data_q[slot][lane] <= serve_words[lane];
        end
      end
    end
  end

  // pick register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_q       <= '0;
      last_pick_q  <= '0;
    end else if (pick_load) begin
      pick_valid_q <= candidates != '0;
      pick_q       <= grant;
      if (candidates != '0) begin
        last_pick_q <= grant;
      end
    end
  end

  // writeback register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writeback_valid_q  <= 1'b0;
      writeback_record_q <= '0;
      writeback_slot_q   <= '0;
    end else if (!writeback_valid_q || writeback_ready) begin
      writeback_valid_q <= pick_valid_q;
      if (pick_valid_q) begin
        writeback_record_q <= pick_record;
        writeback_slot_q   <= pick_index;
      end
    end
  end

  assign writeback_valid = writeback_valid_q;
  assign writeback_record = writeback_record_q;
  assign gather_addr_free_valid = returned;
  assign gather_addr_free_slot = writeback_slot_q;
  assign gather_csr_busy = busy_q != '0;

endmodule
