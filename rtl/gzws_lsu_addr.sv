module gzws_lsu_addr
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
    input  logic          clk,
    input  logic          rst_n,
    input  logic          dispatch_valid,
    output logic          dispatch_ready,
    // the pc and the third operand are not used by loads and stores
    /* verilator lint_off UNUSEDSIGNAL */
    input  dispatch_t     dispatch_subwarp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          csr_addr_hold,
    output logic          addr_gather_alloc_valid_a,
    output slot_t         addr_gather_alloc_slot_a,
    output slot_entry_t   addr_gather_alloc_entry_a,
    output logic          addr_gather_offsets_valid_b,
    output slot_t         addr_gather_offsets_slot_b,
    output lane_offsets_t addr_gather_offsets_b,
    output logic          addr_coalesce_valid_b,
    output lsu_subwarp_t  addr_coalesce_subwarp_b,
    input  logic          coalesce_addr_ready_b,
    input  logic          gather_addr_free_valid,
    input  slot_t         gather_addr_free_slot,
    output logic          addr_csr_accept_valid,
    output lsu_op_e       addr_csr_accept_op,
    output logic          addr_csr_busy
);

  localparam int BUFFER_DEPTH = 2;
  localparam int BUFFER_COUNT_W = $clog2(BUFFER_DEPTH + 1);
  localparam int FREE_COUNT_W = $clog2(NUM_SLOTS + 1);

  typedef logic [NUM_SLOTS-1:0] slots_t;
  typedef logic [FREE_COUNT_W-1:0] free_count_t;

  typedef struct packed {
    tag_t       tag;
    lsu_op_e    op;
    data_t      imm;
    lanes_t     lane_valid;
    lane_rows_t lane_row;
    lane_data_t base;
    lane_data_t store_data;
  } buffer_entry_t;

  // lowest set bit, as a slot index
  function automatic slot_t first_slot(slots_t slots);
    slots_t lowest;
    slots_t with_bit;
    lowest = slots & (~slots + 1'b1);
    for (int index_bit = 0; index_bit < SLOT_W; index_bit++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        with_bit[slot] = 1'((slot >> index_bit) & 1);
      end
      first_slot[index_bit] = |(lowest & with_bit);
    end
  endfunction

  // input buffer
  buffer_entry_t                      buffer_push_entry;
  buffer_entry_t                      buffer_head;
  logic                               buffer_push;
  logic                               buffer_pop;
  logic                               buffer_empty;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               buffer_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [BUFFER_COUNT_W-1:0] buffer_count;

  // slot pool
  slots_t                             slot_free_q;
  free_count_t                        slot_free_count_q;
  slot_t                              slot_pick_q;
  logic                               slot_return_valid_q;
  slot_t                              slot_return_slot_q;
  slots_t                             slot_free_returned;
  slots_t                             slot_free_taken;
  free_count_t                        slot_free_held;

  // ready and accept
  logic                               dispatch_ready_q;
  logic                               dispatch_ready_next;
  logic          [  FREE_COUNT_W-1:0] buffer_count_held;
  logic                               accept_valid_q;
  lsu_op_e                            accept_op_q;

  // address register
  lsu_subwarp_t                       subwarp_b_q;
  lsu_subwarp_t                       subwarp_b_next;
  /* verilator lint_off UNUSEDSIGNAL */
  data_t         [     NUM_LANES-1:0] lane_address;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               subwarp_valid_b_q;
  logic                               subwarp_loaded_b_q;
  logic                               subwarp_free_b;

  // accept
  assign dispatch_ready = dispatch_ready_q;
  assign buffer_push = dispatch_valid && dispatch_ready_q;

  always_comb begin
    buffer_push_entry.tag        = dispatch_subwarp.tag;
    buffer_push_entry.op         = op_of(dispatch_subwarp.opcode);
    buffer_push_entry.imm        = dispatch_subwarp.imm;
    buffer_push_entry.lane_valid = dispatch_subwarp.lane_valid;
    buffer_push_entry.lane_row   = dispatch_subwarp.lane_row;
    buffer_push_entry.base       = dispatch_subwarp.operand[0];
    buffer_push_entry.store_data = dispatch_subwarp.operand[1];
  end

  gzws_fifo #(
      .T    (buffer_entry_t),
      .DEPTH(BUFFER_DEPTH)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (buffer_push),
      .push_data(buffer_push_entry),
      .pop      (buffer_pop),
      .pop_data (buffer_head),
      .empty    (buffer_empty),
      .full     (buffer_full),
      .count    (buffer_count)
  );

  // The head always has a slot, because dispatch_ready keeps the free slots above the
  // buffer occupancy, so it leaves whenever the address register can take it.
  assign subwarp_free_b = !subwarp_valid_b_q || coalesce_addr_ready_b;
  assign buffer_pop = !buffer_empty && subwarp_free_b;

  // A returned slot is registered before it joins the pool, to keep the return
  // arbitration of the gather unit off the pick path. It can be taken again from the
  // second cycle after its return.
  assign slot_free_returned = slot_free_q |
      (slot_return_valid_q ? slots_t'(1) << slot_return_slot_q : '0);
  assign slot_free_taken = slot_free_returned & ~(slots_t'(1) << slot_pick_q);
  assign slot_free_held = slot_free_count_q + FREE_COUNT_W'(slot_return_valid_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_return_valid_q <= 1'b0;
    end else begin
      slot_return_valid_q <= gather_addr_free_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (gather_addr_free_valid) begin
      slot_return_slot_q <= gather_addr_free_slot;
    end
  end

  // Both candidates for the next pick are formed from registered state, and the pop,
  // which arrives late through the coalescer's line compare, only selects between them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_q       <= '1;
      slot_free_count_q <= FREE_COUNT_W'(NUM_SLOTS);
      slot_pick_q       <= '0;
    end else begin
      slot_free_q <= buffer_pop ? slot_free_taken : slot_free_returned;
      slot_free_count_q <= buffer_pop ? slot_free_held - 1'b1 : slot_free_held;
      slot_pick_q <= buffer_pop ? first_slot(slot_free_taken) : first_slot(slot_free_returned);
    end
  end

  // A pop lowers the occupancy and the free slots by one each, so it leaves their
  // comparison as it is and only allows one more entry in the buffer.
  assign buffer_count_held = FREE_COUNT_W'(buffer_count) + FREE_COUNT_W'(buffer_push);
  assign dispatch_ready_next = !csr_addr_hold && slot_free_held > buffer_count_held &&
      (buffer_pop || buffer_count_held <= FREE_COUNT_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_ready_q <= 1'b0;
    end else begin
      dispatch_ready_q <= dispatch_ready_next;
    end
  end

  // slot entry
  assign addr_gather_alloc_valid_a            = buffer_pop;
  assign addr_gather_alloc_slot_a             = slot_pick_q;
  assign addr_gather_alloc_entry_a.tag        = buffer_head.tag;
  assign addr_gather_alloc_entry_a.op         = buffer_head.op;
  assign addr_gather_alloc_entry_a.lane_valid = buffer_head.lane_valid;
  assign addr_gather_alloc_entry_a.lane_row   = buffer_head.lane_row;

  // lane addresses, whose low two bits are ignored
  always_comb begin
    subwarp_b_next.slot       = slot_pick_q;
    subwarp_b_next.op         = buffer_head.op;
    subwarp_b_next.lane_valid = buffer_head.lane_valid;
    subwarp_b_next.store_data = buffer_head.store_data;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_address[lane] = buffer_head.base[lane] + buffer_head.imm;
      subwarp_b_next.lane_line[lane] = lane_address[lane][DATA_W-1-:LINE_W];
      subwarp_b_next.lane_offset[lane] = lane_address[lane][2+:OFFSET_W];
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_pop) begin
      subwarp_b_q <= subwarp_b_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      subwarp_valid_b_q  <= 1'b0;
      subwarp_loaded_b_q <= 1'b0;
    end else begin
      subwarp_valid_b_q  <= buffer_pop || !subwarp_free_b;
      subwarp_loaded_b_q <= buffer_pop;
    end
  end

  assign addr_coalesce_valid_b       = subwarp_valid_b_q;
  assign addr_coalesce_subwarp_b     = subwarp_b_q;

  // offsets go to the slot once, in the first cycle in the address register
  assign addr_gather_offsets_valid_b = subwarp_loaded_b_q;
  assign addr_gather_offsets_slot_b  = subwarp_b_q.slot;
  assign addr_gather_offsets_b       = subwarp_b_q.lane_offset;

  // counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_valid_q <= 1'b0;
      accept_op_q    <= OP_LOAD;
    end else begin
      accept_valid_q <= buffer_push;
      if (buffer_push) begin
        accept_op_q <= buffer_push_entry.op;
      end
    end
  end

  assign addr_csr_accept_valid = accept_valid_q;
  assign addr_csr_accept_op    = accept_op_q;
  assign addr_csr_busy         = !buffer_empty || subwarp_valid_b_q;

endmodule
