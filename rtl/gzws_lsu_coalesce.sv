module gzws_lsu_coalesce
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
    input  logic         clk,
    input  logic         rst_n,
    input  logic         addr_coalesce_valid_b,
    input  lsu_subwarp_t addr_coalesce_subwarp_b,
    output logic         coalesce_addr_ready_b,
    output logic         coalesce_tags_valid_c,
    output access_t      coalesce_tags_access_c,
    input  logic         tags_coalesce_ready,
    output logic         coalesce_gather_done_valid_c,
    output slot_t        coalesce_gather_done_slot_c,
    output logic         coalesce_csr_illegal
);

  localparam int NUM_NODES = 2 * NUM_LANES - 1;

  // word of the line that each lane stores, one-hot
  typedef logic [NUM_LANES-1:0][NUM_LANES-1:0] lane_words_t;

  // line of the lowest lane of a mask
  function automatic line_t lowest_line(lanes_t lanes, lane_lines_t lines);
    lanes_t lowest;
    lanes_t with_bit;
    lowest = lanes & (~lanes + 1'b1);
    for (int line_bit = 0; line_bit < LINE_W; line_bit++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        with_bit[lane] = lines[lane][line_bit];
      end
      lowest_line[line_bit] = |(lowest & with_bit);
    end
  endfunction

  // sub-warp register
  logic                        subwarp_valid_c_q;
  logic                        retire_c_q;
  logic                        illegal_c_q;
  logic                        store_c_q;
  lanes_t                      remaining_c_q;
  slot_t                       slot_c_q;
  line_t                       leader_line_c_q;
  lane_lines_t                 lane_line_c_q;
  lane_words_t                 lane_word_c_q;
  lane_data_t                  store_data_c_q;
  lane_words_t                 lane_word_b;

  // access
  lanes_t                      line_match;
  lanes_t                      joined;
  lanes_t                      left_after;
  logic                        last;
  logic                        access_fire;
  logic                        subwarp_leave;
  logic                        subwarp_take;
  lanes_t                      word_mask;
  lane_data_t                  words;
  logic        [NUM_NODES-1:0] node_valid;
  data_t       [NUM_NODES-1:0] node_data;

  // line grouping
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      line_match[lane] = lane_line_c_q[lane] == leader_line_c_q;
    end
  end

  assign joined = remaining_c_q & line_match;
  assign left_after = remaining_c_q & ~line_match;
  assign last = left_after == '0;

  // An illegal or empty sub-warp makes no access and leaves in its first cycle here.
  assign coalesce_tags_valid_c = subwarp_valid_c_q && !retire_c_q;
  assign access_fire = coalesce_tags_valid_c && tags_coalesce_ready;
  assign subwarp_leave = subwarp_valid_c_q && (retire_c_q || (tags_coalesce_ready && last));
  assign coalesce_addr_ready_b = !subwarp_valid_c_q || subwarp_leave;
  assign subwarp_take = addr_coalesce_valid_b && coalesce_addr_ready_b;

  // Store offsets are decoded on the way in, so the word select below starts from the
  // line compare alone. Loads keep no words.
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int word = 0; word < NUM_LANES; word++) begin
        lane_word_b[lane][word] = addr_coalesce_subwarp_b.op == OP_STORE &&
            addr_coalesce_subwarp_b.lane_offset[lane] == offset_t'(word);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      subwarp_valid_c_q <= 1'b0;
      retire_c_q        <= 1'b0;
      illegal_c_q       <= 1'b0;
      store_c_q         <= 1'b0;
      remaining_c_q     <= '0;
    end else begin
      subwarp_valid_c_q <= subwarp_take || (subwarp_valid_c_q && !subwarp_leave);
      if (subwarp_take) begin
        retire_c_q <= addr_coalesce_subwarp_b.op == OP_ILLEGAL ||
            addr_coalesce_subwarp_b.lane_valid == '0;
        illegal_c_q <= addr_coalesce_subwarp_b.op == OP_ILLEGAL;
        store_c_q <= addr_coalesce_subwarp_b.op == OP_STORE;
      end
      if (subwarp_take) begin
        remaining_c_q <= addr_coalesce_subwarp_b.lane_valid;
      end else if (access_fire) begin
        remaining_c_q <= left_after;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (subwarp_take) begin
      slot_c_q       <= addr_coalesce_subwarp_b.slot;
      lane_line_c_q  <= addr_coalesce_subwarp_b.lane_line;
      lane_word_c_q  <= lane_word_b;
      store_data_c_q <= addr_coalesce_subwarp_b.store_data;
    end
  end

  // The leader's line is kept in a register, so the compare starts from flops and the
  // select of the next leader's line sits at the end of the cycle.
  always_ff @(posedge clk) begin
    if (subwarp_take) begin
      leader_line_c_q <=
          lowest_line(addr_coalesce_subwarp_b.lane_valid, addr_coalesce_subwarp_b.lane_line);
    end else if (access_fire) begin
      leader_line_c_q <= lowest_line(left_after, lane_line_c_q);
    end
  end

  // Each word of the line is taken from the lowest joined lane that stores it, through
  // a balanced tree of two-way selects rather than a priority chain.
  always_comb begin
    node_valid = '0;
    node_data  = '0;
    word_mask  = '0;
    words      = '0;
    for (int word = 0; word < NUM_LANES; word++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        node_valid[NUM_LANES-1+lane] = joined[lane] && lane_word_c_q[lane][word];
        node_data[NUM_LANES-1+lane]  = node_valid[NUM_LANES-1+lane] ? store_data_c_q[lane] : '0;
      end
      for (int node = NUM_LANES - 2; node >= 0; node--) begin
        node_valid[node] = node_valid[2*node+1] || node_valid[2*node+2];
        node_data[node]  = node_valid[2*node+1] ? node_data[2*node+1] : node_data[2*node+2];
      end
      word_mask[word] = node_valid[0];
      words[word]     = node_data[0];
    end
  end

  assign coalesce_tags_access_c.slot      = slot_c_q;
  assign coalesce_tags_access_c.write     = store_c_q;
  assign coalesce_tags_access_c.last      = last;
  assign coalesce_tags_access_c.line      = leader_line_c_q;
  assign coalesce_tags_access_c.lanes     = joined;
  assign coalesce_tags_access_c.word_mask = word_mask;
  assign coalesce_tags_access_c.words     = words;

  // retirement without an access
  assign coalesce_gather_done_valid_c     = subwarp_valid_c_q && retire_c_q;
  assign coalesce_gather_done_slot_c      = slot_c_q;
  assign coalesce_csr_illegal             = subwarp_valid_c_q && illegal_c_q;

endmodule
