// the harness that includes these invariants names the former u_former and the property checker
// u_props, and gives the scheduler's count of former queue entries as queue_used
localparam int LEMMA_INDEX_W = $clog2(FORMER_QUEUE_DEPTH);
localparam int LEMMA_ENTRIES_W = $clog2(FORMER_QUEUE_DEPTH + 1);
localparam int SUM_W = $clog2((FORMER_QUEUE_DEPTH + 2) * ROWS + 2);

typedef logic [SUM_W-1:0] sum_t;

typedef enum logic [1:0] {
  WATCH_QUEUE  = 2'd0,
  WATCH_WORK   = 2'd1,
  WATCH_OUTPUT = 2'd2
} watch_stage_e;

function automatic sum_t subwarp_count(mask_t mask);
  return sum_t'(u_props.subwarp_count(mask));
endfunction

// threads of the next sub-warp taken from a remaining mask
function automatic mask_t first_subwarp(mask_t mask);
  mask_t taken;
  logic  found;
  taken = '0;
  found = 1'b0;
  if (VARIANT == VARIANT_R) begin
    for (int row = 0; row < ROWS; row++) begin
      if (!found && mask[row*NUM_LANES+:NUM_LANES] != '0) begin
        found = 1'b1;
        taken[row*NUM_LANES+:NUM_LANES] = mask[row*NUM_LANES+:NUM_LANES];
      end
    end
  end else begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      found = 1'b0;
      for (int row = 0; row < ROWS; row++) begin
        if (!found && mask[row*NUM_LANES+lane]) begin
          found = 1'b1;
          taken[row*NUM_LANES+lane] = 1'b1;
        end
      end
    end
  end
  return taken;
endfunction

logic         [   LEMMA_ENTRIES_W-1:0] queue_entries;
sum_t                                  owed_total;
sum_t                                  owed_ahead;
logic         [FORMER_QUEUE_DEPTH-1:0] entry_ahead;
mask_t                                 output_threads;
logic                                  fifo_ok;

watch_stage_e                          watch_stage_q;
logic         [     LEMMA_INDEX_W-1:0] watch_slot_q;
count_t                                watch_count_q;
mask_t                                 watch_mask_q;
logic                                  watch_behind_full_q;

// where the watched instruction sits in the former
always_ff @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    watch_stage_q <= WATCH_QUEUE;
  end else if (u_props.watch_start) begin
    watch_stage_q <= WATCH_QUEUE;
  end else if (watch_stage_q == WATCH_QUEUE && u_former.queue_pop &&
               u_former.queue_read_index_q == watch_slot_q) begin
    watch_stage_q <= WATCH_WORK;
  end else if (watch_stage_q == WATCH_WORK && u_former.work_advance && u_former.work_last) begin
    watch_stage_q <= WATCH_OUTPUT;
  end
end

always_ff @(posedge clk) begin
  if (u_props.watch_start) begin
    watch_slot_q <= u_former.queue_write_index_q;
    watch_count_q <= u_props.subwarp_count(u_former.sched_issue_s1.mask);
    watch_mask_q <= u_former.sched_issue_s1.mask;
    watch_behind_full_q <= queue_entries == LEMMA_ENTRIES_W'(FORMER_QUEUE_DEPTH - 1) &&
        u_former.work_active && u_former.output_valid_q;
  end
end

// sub-warps still to come from the whole former, and from the part ahead of the watched one
always_comb begin
  queue_entries = '0;
  owed_total = sum_t'(u_former.output_valid_q) + subwarp_count(u_former.work_remaining_q);
  for (int entry = 0; entry < FORMER_QUEUE_DEPTH; entry++) begin
    if (u_former.queue_valid_q[entry]) begin
      queue_entries = queue_entries + 1'b1;
      owed_total = owed_total + subwarp_count(u_former.queue_entries_q[entry].mask);
    end
  end
end

always_comb begin
  logic [LEMMA_INDEX_W-1:0] index;
  logic                     slot_reached;
  owed_ahead = sum_t'(u_former.output_valid_q) + subwarp_count(u_former.work_remaining_q);
  entry_ahead = '0;
  slot_reached = 1'b0;
  fifo_ok = u_former.queue_write_index_q ==
      LEMMA_INDEX_W'(u_former.queue_read_index_q + queue_entries);
  for (int offset = 0; offset < FORMER_QUEUE_DEPTH; offset++) begin
    index = LEMMA_INDEX_W'(u_former.queue_read_index_q + offset);
    if (index == watch_slot_q) begin
      slot_reached = 1'b1;
    end
    if (!slot_reached) begin
      entry_ahead[index] = 1'b1;
      owed_ahead = owed_ahead + subwarp_count(u_former.queue_entries_q[index].mask);
    end
    if (u_former.queue_valid_q[index] != (offset < int'(queue_entries))) begin
      fifo_ok = 1'b0;
    end
  end
end

assign output_threads = u_former.output_valid_q ? u_props.emitted : '0;

always_comb begin
  if (rst_n) begin
    a_fifo_order : assert (fifo_ok);
    a_queue_used :
    assert (int'(queue_used) == int'(queue_entries) + int'(u_former.queue_pop_q) &&
                           int'(queue_used) <= FORMER_QUEUE_DEPTH);
    a_owed_total : assert (sum_t'(u_props.owed_q) == owed_total);
    if (u_former.output_valid_q) begin
      a_output_threads :
      assert (u_props.emitted != '0 && u_props.rows_in_range &&
                                 (VARIANT != VARIANT_R || u_props.rows_uniform));
    end
    if (u_props.watch_valid_q) begin
      a_watch_stage :
      assert (watch_stage_q != 2'd3 &&
                              u_props.watch_first_q == (u_props.watch_left_q == watch_count_q) &&
                              u_props.watch_left_q <= watch_count_q &&
                              u_props.watch_left_q != '0);
      if (watch_stage_q == WATCH_QUEUE) begin
        a_watch_queued :
        assert (u_former.queue_valid_q[watch_slot_q] &&
                                 u_former.queue_entries_q[watch_slot_q].mask ==
                                 u_props.watch_remaining_q &&
                                 u_former.queue_entries_q[watch_slot_q].instr.warp ==
                                 u_props.watch_warp_q && u_props.watch_remaining_q != '0 &&
                                 sum_t'(u_props.watch_left_q) ==
                                 subwarp_count(
            u_props.watch_remaining_q
        ) && sum_t'(u_props.watch_ahead_q) == owed_ahead && u_props.watch_left_q == watch_count_q);
      end
      if (watch_stage_q == WATCH_WORK) begin
        a_watch_working :
        assert (u_former.work_instr_q.warp == u_props.watch_warp_q &&
                                  u_former.work_remaining_q != '0);
        if (u_props.watch_ahead_q != '0) begin
          a_watch_behind_output :
          assert (u_props.watch_ahead_q == 1'b1 &&
                                           u_former.output_valid_q &&
                                           u_former.work_remaining_q ==
                                           u_props.watch_remaining_q &&
                                           sum_t'(u_props.watch_left_q) ==
                                           subwarp_count(
              u_former.work_remaining_q
          ) && u_props.watch_first_q);
        end else begin
          a_watch_split :
          assert ((u_former.work_remaining_q & output_threads) == '0 &&
                                  u_props.watch_remaining_q ==
                                  (u_former.work_remaining_q | output_threads) &&
                                  sum_t'(u_props.watch_left_q) ==
                                  subwarp_count(
              u_props.watch_remaining_q
          ) && (!u_former.output_valid_q || output_threads == first_subwarp(
              u_props.watch_remaining_q
          )) && (!u_former.output_valid_q || u_former.output_subwarp_q.warp == u_props.watch_warp_q)
              && (u_props.watch_first_q || u_props.watch_left_q != watch_count_q));
        end
      end
      if (watch_stage_q == WATCH_OUTPUT) begin
        a_watch_last :
        assert (u_former.output_valid_q && u_props.watch_ahead_q == '0 &&
                               u_former.output_subwarp_q.warp == u_props.watch_warp_q &&
                               u_props.watch_remaining_q == output_threads &&
                               u_props.watch_left_q == count_t'(1));
      end
    end
  end
end
