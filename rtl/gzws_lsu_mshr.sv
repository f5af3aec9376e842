module gzws_lsu_mshr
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

    // free entry for the next primary miss
    output logic  mshr_tags_free_valid,
    output mshr_t mshr_tags_free_index,

    // updates decided by T
    input logic        tags_mshr_alloc_valid_t,
    input mshr_alloc_t tags_mshr_alloc_t,
    input logic        tags_mshr_merge_valid_t,
    input mshr_t       tags_mshr_merge_index_t,
    input target_t     tags_mshr_merge_target_t,
    input logic        tags_mshr_no_install_valid_t,
    input mshr_t       tags_mshr_no_install_index_t,

    // read requests taken by the memory side
    input logic         mem_request_valid,
    input logic         mem_request_ready,
    // only the kind and identifier of a request are used
    /* verilator lint_off UNUSEDSIGNAL */
    input mem_request_t mem_request,
    /* verilator lint_on UNUSEDSIGNAL */

    // entry read and retired by the fill
    input  mshr_t         fill_mshr_index,
    input  target_index_t fill_mshr_target_index,
    input  logic          fill_mshr_install_valid,
    input  logic          fill_mshr_release_valid,
    output logic          mshr_fill_waiting,
    output line_t         mshr_fill_line,
    output way_t          mshr_fill_way,
    output logic          mshr_fill_no_install,
    output target_count_t mshr_fill_count,
    output target_t       mshr_fill_target,

    output logic mshr_csr_busy
);

  typedef logic [NUM_MSHRS-1:0] entries_t;

  // bit i set when any bit from 0 to i is set
  function automatic entries_t prefix_or(entries_t bits);
    entries_t result;
    result = bits;
    for (int span = 1; span < NUM_MSHRS; span = span * 2) begin
      result = result | (result << span);
    end
    return result;
  endfunction

  function automatic mshr_t encode(entries_t one_hot);
    mshr_t index;
    index = '0;
    for (int entry = 0; entry < NUM_MSHRS; entry++) begin
      if (one_hot[entry]) begin
        index = index | mshr_t'(entry);
      end
    end
    return index;
  endfunction

  // entry state
  mshr_state_e                      state_q         [NUM_MSHRS];
  logic                             read_sent_q     [NUM_MSHRS];
  logic                             no_install_q    [NUM_MSHRS];
  target_count_t                    count_q         [NUM_MSHRS];
  line_t                            line_q          [NUM_MSHRS];
  way_t                             way_q           [NUM_MSHRS];
  target_t       [MSHR_TARGETS-1:0] targets_q       [NUM_MSHRS];

  logic                             read_sent;

  // free pick
  logic                             free_valid_q;
  mshr_t                            free_index_q;
  entries_t                         free;
  entries_t                         free_other;
  entries_t                         lowest_free;
  entries_t                         lowest_other;
  logic                             free_valid_next;
  mshr_t                            free_index_next;

  always_comb begin
    for (int entry = 0; entry < NUM_MSHRS; entry++) begin
      free[entry] = state_q[entry] == MSHR_FREE;
    end
  end

  // The pick is a register, so an allocation in this cycle can only be excluded by index.
  // The entry named now is left out of the next pick whenever T takes it, and T's late
  // allocate signal only chooses between two picks made from registered state.
  assign free_other   = free & ~(entries_t'(1) << free_index_q);
  assign lowest_free  = free & ~(prefix_or(free) << 1);
  assign lowest_other = free_other & ~(prefix_or(free_other) << 1);

  always_comb begin
    if (tags_mshr_alloc_valid_t) begin
      free_valid_next = free_other != '0;
      free_index_next = encode(lowest_other);
    end else if (free_valid_q) begin
      free_valid_next = 1'b1;
      free_index_next = free_index_q;
    end else begin
      free_valid_next = free != '0;
      free_index_next = encode(lowest_free);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
      free_index_q <= '0;
    end else begin
      free_valid_q <= free_valid_next;
      free_index_q <= free_index_next;
    end
  end

  assign mshr_tags_free_valid = free_valid_q;
  assign mshr_tags_free_index = free_index_q;

  assign read_sent = mem_request_valid && mem_request_ready && !mem_request.write;

  // state, bits and target count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < NUM_MSHRS; entry++) begin
        state_q[entry]      <= MSHR_FREE;
        read_sent_q[entry]  <= 1'b0;
        no_install_q[entry] <= 1'b0;
        count_q[entry]      <= '0;
      end
    end else begin
      for (int entry = 0; entry < NUM_MSHRS; entry++) begin
        if (tags_mshr_alloc_valid_t && tags_mshr_alloc_t.index == mshr_t'(entry)) begin
          state_q[entry] <= MSHR_WAITING;
        end else if (fill_mshr_install_valid && fill_mshr_index == mshr_t'(entry)) begin
          state_q[entry] <= MSHR_SERVING;
        end else if (fill_mshr_release_valid && fill_mshr_index == mshr_t'(entry)) begin
          state_q[entry] <= MSHR_FREE;
        end

        if (tags_mshr_alloc_valid_t && tags_mshr_alloc_t.index == mshr_t'(entry)) begin
          read_sent_q[entry] <= 1'b0;
        end else if (read_sent && mem_request.mshr == mshr_t'(entry)) begin
          read_sent_q[entry] <= 1'b1;
        end

        if (tags_mshr_alloc_valid_t && tags_mshr_alloc_t.index == mshr_t'(entry)) begin
          no_install_q[entry] <= 1'b0;
        end else if (tags_mshr_no_install_valid_t &&
                     tags_mshr_no_install_index_t == mshr_t'(entry)) begin
          no_install_q[entry] <= 1'b1;
        end

        // a merge in the install cycle still counts, and the fill serves it
        if (tags_mshr_alloc_valid_t && tags_mshr_alloc_t.index == mshr_t'(entry)) begin
          count_q[entry] <= target_count_t'(1);
        end else if (tags_mshr_merge_valid_t && tags_mshr_merge_index_t == mshr_t'(entry)) begin
          count_q[entry] <= count_q[entry] + 1'b1;
        end
      end
    end
  end

  // line, way and targets, written before they are read
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < NUM_MSHRS; entry++) begin
      if (tags_mshr_alloc_valid_t && tags_mshr_alloc_t.index == mshr_t'(entry)) begin
        line_q[entry]       <= tags_mshr_alloc_t.line;
        way_q[entry]        <= tags_mshr_alloc_t.way;
        targets_q[entry][0] <= tags_mshr_alloc_t.target;
      end
      for (int target = 1; target < MSHR_TARGETS; target++) begin
        if (tags_mshr_merge_valid_t && tags_mshr_merge_index_t == mshr_t'(entry) &&
            count_q[entry] == target_count_t'(target)) begin
          targets_q[entry][target] <= tags_mshr_merge_target_t;
        end
      end
    end
  end

  // An entry is allocated before its read leaves the request queue, so a response is only
  // expected once the memory side has taken the read.
  assign mshr_fill_waiting = state_q[fill_mshr_index] == MSHR_WAITING &&
      read_sent_q[fill_mshr_index];
  assign mshr_fill_line = line_q[fill_mshr_index];
  assign mshr_fill_way = way_q[fill_mshr_index];
  assign mshr_fill_no_install = no_install_q[fill_mshr_index];
  assign mshr_fill_count = count_q[fill_mshr_index];
  assign mshr_fill_target = targets_q[fill_mshr_index][fill_mshr_target_index];

  assign mshr_csr_busy = free != '1;

endmodule
