module gzws_launch
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_REGS,
    `include "gzws_types.svh"
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          launch_valid,
    output logic          launch_ready,
    input  launch_beat_t  launch_beat,
    output logic          launch_writeback_valid,
    output launch_write_t launch_writeback_write,
    input  logic          writeback_launch_ready,
    output logic          launch_warp_start_valid,
    output warp_start_t   launch_warp_start,
    input  logic          done_valid,
    // a trapped warp frees its slot like any other
    /* verilator lint_off UNUSEDSIGNAL */
    input  done_t         done,
    /* verilator lint_on UNUSEDSIGNAL */
    output errors_t       launch_csr_error
);

  typedef logic [NUM_WARPS-1:0] slots_t;
  typedef logic [WG_SIZE_W-1:0] group_count_t;

  typedef enum logic [1:0] {
    PORT_HEADER    = 2'd0,
    PORT_REGISTERS = 2'd1,
    PORT_DISCARD   = 2'd2
  } port_state_e;

  typedef enum logic [2:0] {
    ACTION_DROP_BEAT   = 3'd0,
    ACTION_DROP_LAUNCH = 3'd1,
    ACTION_SKIP        = 3'd2,
    ACTION_NEW_GROUP   = 3'd3,
    ACTION_JOIN_GROUP  = 3'd4,
    ACTION_WRITE       = 3'd5,
    ACTION_BAD_ROW     = 3'd6
  } action_e;

  localparam bit ROW_RANGE_CHECK = (1 << ROW_W) > ROWS;

  // port and slot state
  port_state_e                    port_state_q;
  logic                           launch_ready_q;
  action_e                        action_q;
  errors_t                        action_error_q;
  warp_t                          action_slot_q;
  slots_t                         action_reserve_q;
  errors_t                        launch_csr_error_q;

  slots_t                         slot_reserved_q;
  slots_t                         slot_taken_q;
  logic                           partial_valid_q;
  warp_t                          partial_group_q;

  logic           [NUM_WARPS-1:0] group_in_use_q;
  group_count_t   [NUM_WARPS-1:0] group_size_q;
  group_count_t   [NUM_WARPS-1:0] group_launched_q;
  group_count_t   [NUM_WARPS-1:0] group_completed_q;

  logic                           launch_writeback_valid_q;
  logic                           write_last_q;
  launch_write_t                  launch_writeback_write_q;
  logic                           launch_warp_start_valid_q;
  warp_start_t                    launch_warp_start_q;

  // decision for the beat on the port
  launch_header_t                 header;
  warp_t                          header_group;
  logic                           header_group_exists;
  logic                           header_in_use;
  group_count_t                   header_size;
  group_count_t                   header_launched;
  group_count_t                   done_size;
  group_count_t                   done_completed;
  logic                           header_bad;
  logic                           header_interleaved;
  logic                           group_in_use;
  logic                           group_size_mismatch;
  logic                           group_full;
  logic                           done_retires;
  slots_t                         slot_free;
  slots_t                         slots_remaining;
  slots_t                         reserve_select;
  logic                           slots_enough;
  slots_t                         join_candidates;
  logic                           write_free;
  logic                           header_drop_bad;
  logic                           header_drop_interleaved;
  logic                           header_drop_full;
  logic                           header_join;
  logic                           header_new;
  logic                           row_bad;
  logic                           decide_fits;
  logic                           port_header;
  logic                           port_registers;
  logic                           beat_header;
  logic                           decide_go;
  action_e                        decide_action;
  errors_t                        decide_error;
  warp_t                          decide_slot;

  // transfer and its effects
  logic                           accept;
  logic                           accept_header;
  logic                           accept_new;
  logic                           accept_join;
  logic                           accept_write;
  port_state_e                    port_state_d;
  logic                           start_now;
  slots_t                         done_slot;
  logic           [NUM_WARPS-1:0] group_header;
  logic           [NUM_WARPS-1:0] group_opened;
  logic           [NUM_WARPS-1:0] group_done;
  mask_t                          thread_mask;

  function automatic warp_t lowest_slot(slots_t slots);
    warp_t index;
    index = '0;
    for (int slot = NUM_WARPS - 1; slot >= 0; slot--) begin
      if (slots[slot]) begin
        index = warp_t'(slot);
      end
    end
    return index;
  endfunction

  assign header = launch_beat.header_fields;
  assign header_group = header.workgroup;

  // table lookups by decode, so an index past NUM_WARPS reads zero
  always_comb begin
    header_group_exists = 1'b0;
    header_in_use       = 1'b0;
    header_size         = '0;
    header_launched     = '0;
    done_size           = '0;
    done_completed      = '0;
    for (int group = 0; group < NUM_WARPS; group++) begin
      if (header_group == warp_t'(group)) begin
        header_group_exists = 1'b1;
        header_in_use       = group_in_use_q[group];
        header_size         = group_size_q[group];
        header_launched     = group_launched_q[group];
      end
      if (done.workgroup == warp_t'(group)) begin
        done_size      = group_size_q[group];
        done_completed = group_completed_q[group];
      end
    end
  end

  // header checks
  assign header_bad = header.workgroup_size == '0 ||
      header.workgroup_size > group_count_t'(NUM_WARPS) ||
      header.thread_count == '0 ||
      header.thread_count > THREAD_COUNT_W'(WARP_WIDTH) ||
      !header_group_exists;
  assign header_interleaved = partial_valid_q && header_group != partial_group_q;

  // A completion in the decision cycle is applied to the view of the tables, because the
  // decision is registered and the tables already hold it when the header is accepted.
  assign done_slot = done_valid ? slots_t'(1) << done.warp : '0;
  assign done_retires = done_valid && done_completed + 1'b1 == done_size;
  assign group_in_use = header_in_use && !(done_retires && done.workgroup == header_group);
  assign group_size_mismatch = group_in_use && header.workgroup_size != header_size;
  assign group_full = group_in_use && header_launched == header_size;
  assign slot_free = ~slot_reserved_q | done_slot;
  assign join_candidates = slot_reserved_q & ~slot_taken_q;

  // lowest free slots for a new workgroup
  always_comb begin
    slots_remaining = ~(slots_t'('1) << header.workgroup_size);
    reserve_select  = '0;
    for (int slot = 0; slot < NUM_WARPS; slot++) begin
      if (slot_free[slot]) begin
        reserve_select[slot] = slots_remaining[0];
        slots_remaining      = slots_remaining >> 1;
      end
    end
    slots_enough = !slots_remaining[0];
  end

  // A beat is judged only when the write register will be free in the transfer cycle, so
  // a start never meets a write completion.
  assign write_free = !launch_writeback_valid_q || writeback_launch_ready;

  // header outcome in priority order
  assign header_drop_bad = header_bad || (!header_interleaved && group_size_mismatch);
  assign header_drop_interleaved = !header_bad && header_interleaved;
  assign header_drop_full = !header_bad && !header_interleaved && !group_size_mismatch &&
      group_full;
  assign header_join = !header_bad && !header_interleaved && !group_size_mismatch &&
      !group_full && group_in_use;
  assign header_new = !header_bad && !header_interleaved && !group_in_use;
  assign row_bad = ROW_RANGE_CHECK && int'(launch_beat.register_fields.row) >= ROWS;

  assign port_header = port_state_q == PORT_HEADER;
  assign port_registers = port_state_q == PORT_REGISTERS;
  assign beat_header = launch_beat.header;

  always_comb begin
    decide_error = '0;
    decide_error[ERR_LAUNCH_BEAT_ORDER] = port_header ? !beat_header :
        beat_header || (port_registers && row_bad);
    decide_error[ERR_LAUNCH_BAD_HEADER] = port_header && beat_header && header_drop_bad;
    decide_error[ERR_LAUNCH_INTERLEAVED] = port_header && beat_header && header_drop_interleaved;
    decide_error[ERR_LAUNCH_GROUP_FULL] = port_header && beat_header && header_drop_full;
  end

  always_comb begin
    decide_action = ACTION_DROP_BEAT;
    if (port_header && beat_header) begin
      decide_action = ACTION_DROP_LAUNCH;
    end
    if (port_header && beat_header && header_join) begin
      decide_action = ACTION_JOIN_GROUP;
    end
    if (port_header && beat_header && header_new) begin
      decide_action = ACTION_NEW_GROUP;
    end
    if (port_registers && !beat_header) begin
      decide_action = row_bad ? ACTION_BAD_ROW : ACTION_WRITE;
    end
    if (port_state_q == PORT_DISCARD && !beat_header) begin
      decide_action = ACTION_SKIP;
    end
  end

  assign decide_slot = header_new ? lowest_slot(reserve_select) : lowest_slot(join_candidates);
  assign decide_fits = decide_action != ACTION_NEW_GROUP || slots_enough;
  assign decide_go   = decide_fits && launch_valid && write_free && !launch_ready_q;

  // Ready is a one-cycle pulse raised for a beat already judged, so every beat takes two
  // cycles and a header that must wait for slots stays on the port.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_ready_q   <= 1'b0;
      action_q         <= ACTION_DROP_BEAT;
      action_error_q   <= '0;
      action_slot_q    <= '0;
      action_reserve_q <= '0;
    end else begin
      launch_ready_q <= decide_go;
      if (decide_go) begin
        action_q         <= decide_action;
        action_error_q   <= decide_error;
        action_slot_q    <= decide_slot;
        action_reserve_q <= decide_action == ACTION_NEW_GROUP ? reserve_select : '0;
      end
    end
  end

  // transfer
  assign accept = launch_valid && launch_ready_q;
  assign accept_new = accept && action_q == ACTION_NEW_GROUP;
  assign accept_join = accept && action_q == ACTION_JOIN_GROUP;
  assign accept_header = accept_new || accept_join;
  assign accept_write = accept && action_q == ACTION_WRITE;
  assign start_now = (accept && launch_beat.last &&
      action_q inside {ACTION_NEW_GROUP, ACTION_JOIN_GROUP, ACTION_BAD_ROW}) ||
      (writeback_launch_ready && write_last_q);

  // a dropped beat leaves the port state alone, whatever its last flag
  always_comb begin
    port_state_d = port_state_q;
    if (action_q == ACTION_DROP_LAUNCH) begin
      port_state_d = PORT_DISCARD;
    end
    if (action_q == ACTION_NEW_GROUP || action_q == ACTION_JOIN_GROUP) begin
      port_state_d = PORT_REGISTERS;
    end
    if (launch_beat.last && action_q != ACTION_DROP_BEAT) begin
      port_state_d = PORT_HEADER;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_state_q <= PORT_HEADER;
    end else if (accept) begin
      port_state_q <= port_state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_csr_error_q <= '0;
    end else begin
      launch_csr_error_q <= accept ? action_error_q : '0;
    end
  end

  // slot bitmaps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_reserved_q <= '0;
      slot_taken_q    <= '0;
    end else if (accept_header || done_valid) begin
      slot_reserved_q <= (slot_reserved_q | (accept_new ? action_reserve_q : '0)) & ~done_slot;
      slot_taken_q <= (slot_taken_q | (accept_header ? slots_t'(1) << action_slot_q : '0)) &
          ~done_slot;
    end
  end

  // Only one workgroup can be partly launched, because headers of another one are refused
  // until it is complete.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_valid_q <= 1'b0;
      partial_group_q <= '0;
    end else if (accept_header) begin
      partial_valid_q <= accept_new ? header.workgroup_size != group_count_t'(1) :
          header_launched + 1'b1 != header_size;
      partial_group_q <= header_group;
    end
  end

  // workgroup table
  always_comb begin
    for (int group = 0; group < NUM_WARPS; group++) begin
      group_header[group] = accept_header && header_group == warp_t'(group);
      group_opened[group] = accept_new && header_group == warp_t'(group);
      group_done[group]   = done_valid && done.workgroup == warp_t'(group);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_in_use_q    <= '0;
      group_size_q      <= '0;
      group_launched_q  <= '0;
      group_completed_q <= '0;
    end else begin
      for (int group = 0; group < NUM_WARPS; group++) begin
        if (group_opened[group] || (group_done[group] && done_retires)) begin
          group_in_use_q[group] <= group_opened[group];
        end
        if (group_opened[group]) begin
          group_size_q[group] <= header.workgroup_size;
        end
        if (group_header[group]) begin
          group_launched_q[group] <= group_opened[group] ? group_count_t'(1) :
              group_launched_q[group] + 1'b1;
        end
        if (group_opened[group] || group_done[group]) begin
          group_completed_q[group] <= group_opened[group] ? '0 : group_completed_q[group] + 1'b1;
        end
      end
    end
  end

  // register writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_writeback_valid_q <= 1'b0;
      write_last_q             <= 1'b0;
    end else if (accept_write || writeback_launch_ready) begin
      launch_writeback_valid_q <= accept_write;
      write_last_q             <= accept_write && launch_beat.last;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_write) begin
      launch_writeback_write_q.warp           <= launch_warp_start_q.warp;
      launch_writeback_write_q.register_index <= launch_beat.register_fields.register_index;
      launch_writeback_write_q.row            <= launch_beat.register_fields.row;
      launch_writeback_write_q.data           <= launch_beat.register_fields.data;
    end
  end

  // warp start
  assign thread_mask = ~(mask_t'('1) << header.thread_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_warp_start_q <= '0;
    end else if (accept_header) begin
      launch_warp_start_q.warp           <= action_slot_q;
      launch_warp_start_q.pc             <= header.pc;
      launch_warp_start_q.mask           <= thread_mask;
      launch_warp_start_q.workgroup      <= header_group;
      launch_warp_start_q.workgroup_size <= header.workgroup_size;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_warp_start_valid_q <= 1'b0;
    end else begin
      launch_warp_start_valid_q <= start_now;
    end
  end

  assign launch_ready = launch_ready_q;
  assign launch_writeback_valid = launch_writeback_valid_q;
  assign launch_writeback_write = launch_writeback_write_q;
  assign launch_warp_start_valid = launch_warp_start_valid_q;
  assign launch_warp_start = launch_warp_start_q;
  assign launch_csr_error = launch_csr_error_q;

endmodule
