module gzws_lsu_tags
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

    // line accesses from C
    input  logic    coalesce_tags_valid_c,
    input  access_t coalesce_tags_access_c,
    output logic    tags_coalesce_ready,

    // MSHR file
    input  logic        mshr_tags_free_valid,
    input  mshr_t       mshr_tags_free_index,
    output logic        tags_mshr_alloc_valid_t,
    output mshr_alloc_t tags_mshr_alloc_t,
    output logic        tags_mshr_merge_valid_t,
    output mshr_t       tags_mshr_merge_index_t,
    output target_t     tags_mshr_merge_target_t,
    output logic        tags_mshr_no_install_valid_t,
    output mshr_t       tags_mshr_no_install_index_t,

    // request queue
    input  logic         memq_tags_space,
    output logic         tags_memq_push_valid_t,
    output mem_request_t tags_memq_push_t,

    // fill
    input logic  fill_tags_install_valid,
    input set_t  fill_tags_install_set,
    input way_t  fill_tags_install_way,
    input line_t fill_tags_install_line,
    input logic  fill_tags_install_keep,
    input logic  fill_tags_d_hold,

    // data array request, a register
    output logic          tags_data_valid_d,
    output data_request_t tags_data_request_d,

    // store completion
    output logic  tags_gather_done_valid_t,
    output slot_t tags_gather_done_slot_t,

    input  logic     csr_tags_invalidate,
    output outcome_e tags_csr_outcome
);

  localparam int BUFFER_DEPTH = 2;
  localparam int BUFFER_COUNT_W = $clog2(BUFFER_DEPTH + 1);

  typedef logic [L1_WAYS-1:0] ways_t;
  typedef logic [BUFFER_COUNT_W-1:0] buffer_count_t;

  // buffer before T, head in entry 0
  access_t       buffer_q           [BUFFER_DEPTH];
  buffer_count_t buffer_count_q;
  logic          ready_q;
  logic          buffer_push;
  logic          buffer_pop;
  buffer_count_t buffer_count_next;

  // way state
  way_state_e    state_q            [     L1_SETS] [L1_WAYS];
  line_tag_t     tag_q              [     L1_SETS] [L1_WAYS];
  mshr_t         way_mshr_q         [     L1_SETS] [L1_WAYS];
  target_count_t way_count_q        [     L1_SETS] [L1_WAYS];
  logic          way_no_install_q   [     L1_SETS] [L1_WAYS];
  way_t          victim_pointer_q   [     L1_SETS];

  // lookup
  access_t       lookup_access_t;
  logic          access_valid_t;
  set_t          lookup_set_t;
  line_tag_t     lookup_tag_t;
  ways_t         match_t;
  ways_t         not_pending_t;
  logic          present_t;
  way_t          match_way_t;
  way_state_e    match_state_t;
  mshr_t         match_mshr_t;
  target_count_t match_count_t;
  logic          match_no_install_t;
  logic          hit_valid_t;
  logic          hit_pending_t;
  logic          install_line_t;
  logic          targets_full_t;
  way_t          victim_pointer_t;
  way_t          victim_way_t;
  logic          victim_found_t;
  outcome_e      outcome_t;
  logic          pass_t;
  logic          hit_t;
  logic          store_t;
  target_t       lookup_target_t;

  // data request register
  logic          data_valid_q;
  data_request_t data_request_q;
  data_request_t data_request_next;

  // The head always sits in entry 0 rather than behind a read pointer, so the set index
  // reaches the set select straight from a flop.
  assign buffer_push = coalesce_tags_valid_c && ready_q;
  assign buffer_pop = pass_t;
  assign buffer_count_next = buffer_count_q + buffer_count_t'(buffer_push) -
      buffer_count_t'(buffer_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_count_q <= '0;
      ready_q        <= 1'b0;
    end else begin
      buffer_count_q <= buffer_count_next;
      ready_q        <= buffer_count_next <= buffer_count_t'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_pop) begin
      if (buffer_count_q == buffer_count_t'(2)) begin
        buffer_q[0] <= buffer_q[1];
      end else if (buffer_push) begin
        buffer_q[0] <= coalesce_tags_access_c;
      end
    end else if (buffer_push && buffer_count_q == '0) begin
      buffer_q[0] <= coalesce_tags_access_c;
    end
    if (buffer_push && !buffer_pop && buffer_count_q == buffer_count_t'(1)) begin
      buffer_q[1] <= coalesce_tags_access_c;
    end
  end

  assign tags_coalesce_ready = ready_q;

  // lookup of the head access
  assign lookup_access_t = buffer_q[0];
  assign access_valid_t = buffer_count_q != '0;
  assign lookup_set_t = lookup_access_t.line[SET_W-1:0];
  assign lookup_tag_t = lookup_access_t.line[LINE_W-1:SET_W];
  assign store_t = lookup_access_t.write;

  always_comb begin
    for (int way = 0; way < L1_WAYS; way++) begin
      match_t[way] = state_q[lookup_set_t][way] != WAY_INVALID &&
          tag_q[lookup_set_t][way] == lookup_tag_t;
      not_pending_t[way] = state_q[lookup_set_t][way] != WAY_PENDING;
    end
  end

  // a line is in at most one way, so the matching way's fields are OR-ed together
  always_comb begin
    match_way_t        = '0;
    match_state_t      = WAY_INVALID;
    match_mshr_t       = '0;
    match_count_t      = '0;
    match_no_install_t = 1'b0;
    for (int way = 0; way < L1_WAYS; way++) begin
      if (match_t[way]) begin
        match_way_t        = match_way_t | way_t'(way);
        match_state_t      = way_state_e'(match_state_t | state_q[lookup_set_t][way]);
        match_mshr_t       = match_mshr_t | way_mshr_q[lookup_set_t][way];
        match_count_t      = match_count_t | way_count_q[lookup_set_t][way];
        match_no_install_t = match_no_install_t | way_no_install_q[lookup_set_t][way];
      end
    end
  end

  assign present_t = match_t != '0;
  assign hit_valid_t = present_t && match_state_t == WAY_VALID;
  assign hit_pending_t = present_t && match_state_t == WAY_PENDING;
  assign targets_full_t = match_count_t >= target_count_t'(MSHR_TARGETS);
  assign install_line_t = fill_tags_install_valid && fill_tags_install_line == lookup_access_t.line;

  // victim, round robin from the set's pointer over the ways that are not pending
  assign victim_pointer_t = victim_pointer_q[lookup_set_t];
  assign victim_found_t = not_pending_t != '0;

  always_comb begin
    victim_way_t = victim_pointer_t;
    for (int step = L1_WAYS - 1; step >= 0; step--) begin
      if (not_pending_t[(int'(victim_pointer_t)+step)%L1_WAYS]) begin
        victim_way_t = way_t'((int'(victim_pointer_t) + step) % L1_WAYS);
      end
    end
  end

  // outcome; a stall names its first cause in the order of outcome_e
  always_comb begin
    outcome_t = OUTCOME_IDLE;
    if (access_valid_t && store_t) begin
      if (install_line_t) begin
        outcome_t = OUTCOME_STALL_INSTALL;
      end else if (hit_valid_t && fill_tags_d_hold) begin
        outcome_t = OUTCOME_STALL_FILL;
      end else if (!memq_tags_space) begin
        outcome_t = OUTCOME_STALL_QUEUE;
      end else if (hit_valid_t) begin
        outcome_t = OUTCOME_STORE_HIT;
      end else if (hit_pending_t) begin
        outcome_t = OUTCOME_STORE_PENDING;
      end else begin
        outcome_t = OUTCOME_STORE_MISS;
      end
    end else if (access_valid_t) begin
      if (hit_valid_t) begin
        outcome_t = fill_tags_d_hold ? OUTCOME_STALL_FILL : OUTCOME_LOAD_HIT;
      end else if (hit_pending_t) begin
        if (install_line_t && match_no_install_t) begin
          outcome_t = OUTCOME_STALL_INSTALL;
        end else if (match_no_install_t) begin
          outcome_t = OUTCOME_STALL_NO_INSTALL;
        end else if (targets_full_t) begin
          outcome_t = OUTCOME_STALL_TARGETS;
        end else begin
          outcome_t = OUTCOME_LOAD_MERGE;
        end
      end else if (!mshr_tags_free_valid) begin
        outcome_t = OUTCOME_STALL_MSHRS;
      end else if (!victim_found_t) begin
        outcome_t = OUTCOME_STALL_WAYS;
      end else if (!memq_tags_space) begin
        outcome_t = OUTCOME_STALL_QUEUE;
      end else begin
        outcome_t = OUTCOME_LOAD_MISS;
      end
    end
  end

  assign pass_t = access_valid_t && !is_stall(outcome_t);
  assign hit_t = outcome_t == OUTCOME_LOAD_HIT || outcome_t == OUTCOME_STORE_HIT;
  assign tags_csr_outcome = outcome_t;

  // MSHR updates
  assign lookup_target_t.slot = lookup_access_t.slot;
  assign lookup_target_t.lanes = lookup_access_t.lanes;

  assign tags_mshr_alloc_valid_t = outcome_t == OUTCOME_LOAD_MISS;
  assign tags_mshr_alloc_t.index = mshr_tags_free_index;
  assign tags_mshr_alloc_t.line = lookup_access_t.line;
  assign tags_mshr_alloc_t.way = victim_way_t;
  assign tags_mshr_alloc_t.target = lookup_target_t;

  assign tags_mshr_merge_valid_t = outcome_t == OUTCOME_LOAD_MERGE;
  assign tags_mshr_merge_index_t = match_mshr_t;
  assign tags_mshr_merge_target_t = lookup_target_t;

  assign tags_mshr_no_install_valid_t = outcome_t == OUTCOME_STORE_PENDING;
  assign tags_mshr_no_install_index_t = match_mshr_t;

  // every store queues its write, a primary miss its read
  assign tags_memq_push_valid_t = pass_t && (store_t || outcome_t == OUTCOME_LOAD_MISS);

  always_comb begin
    tags_memq_push_t       = '0;
    tags_memq_push_t.write = store_t;
    tags_memq_push_t.line  = lookup_access_t.line;
    if (store_t) begin
      tags_memq_push_t.word_mask = lookup_access_t.word_mask;
      tags_memq_push_t.data      = lookup_access_t.words;
    end else begin
      tags_memq_push_t.mshr = mshr_tags_free_index;
    end
  end

  assign tags_gather_done_valid_t = pass_t && store_t && lookup_access_t.last;
  assign tags_gather_done_slot_t  = lookup_access_t.slot;

  // data request for D
  always_comb begin
    data_request_next        = '0;
    data_request_next.access = 1'b1;
    data_request_next.write  = store_t;
    data_request_next.set    = lookup_set_t;
    data_request_next.way    = match_way_t;
    data_request_next.serve  = !store_t;
    data_request_next.target = lookup_target_t;
    if (store_t) begin
      data_request_next.columns = lookup_access_t.word_mask;
      data_request_next.words   = lookup_access_t.words;
    end else begin
      data_request_next.columns = '1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= hit_t;
    end
  end

  always_ff @(posedge clk) begin
    if (hit_t) begin
      data_request_q <= data_request_next;
    end
  end

  assign tags_data_valid_d   = data_valid_q;
  assign tags_data_request_d = data_request_q;

  // Way state. The install is written last, so it wins over a merge or a no-install mark
  // that T writes into the copies of the same way in the install cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int set = 0; set < L1_SETS; set++) begin
        for (int way = 0; way < L1_WAYS; way++) begin
          state_q[set][way] <= WAY_INVALID;
        end
      end
    end else begin
      for (int set = 0; set < L1_SETS; set++) begin
        for (int way = 0; way < L1_WAYS; way++) begin
          if (csr_tags_invalidate && state_q[set][way] == WAY_VALID) begin
            state_q[set][way] <= WAY_INVALID;
          end
          if (outcome_t == OUTCOME_LOAD_MISS && lookup_set_t == set_t'(set) &&
              victim_way_t == way_t'(way)) begin
            state_q[set][way] <= WAY_PENDING;
          end
          if (fill_tags_install_valid && fill_tags_install_set == set_t'(set) &&
              fill_tags_install_way == way_t'(way)) begin
            state_q[set][way] <= fill_tags_install_keep ? WAY_VALID : WAY_INVALID;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int set = 0; set < L1_SETS; set++) begin
      for (int way = 0; way < L1_WAYS; way++) begin
        if (outcome_t == OUTCOME_LOAD_MISS && lookup_set_t == set_t'(set) &&
            victim_way_t == way_t'(way)) begin
          tag_q[set][way]            <= lookup_tag_t;
          way_mshr_q[set][way]       <= mshr_tags_free_index;
          way_count_q[set][way]      <= target_count_t'(1);
          way_no_install_q[set][way] <= 1'b0;
        end
        if (outcome_t == OUTCOME_LOAD_MERGE && lookup_set_t == set_t'(set) &&
            match_way_t == way_t'(way)) begin
          way_count_q[set][way] <= match_count_t + 1'b1;
        end
        if (outcome_t == OUTCOME_STORE_PENDING && lookup_set_t == set_t'(set) &&
            match_way_t == way_t'(way)) begin
          way_no_install_q[set][way] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int set = 0; set < L1_SETS; set++) begin
        victim_pointer_q[set] <= '0;
      end
    end else if (outcome_t == OUTCOME_LOAD_MISS) begin
      victim_pointer_q[lookup_set_t] <= way_t'((int'(victim_way_t) + 1) % L1_WAYS);
    end
  end

endmodule
