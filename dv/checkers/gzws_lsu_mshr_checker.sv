module gzws_lsu_mshr_checker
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
    // records are checked for a few fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic mshr_tags_free_valid,
    input mshr_t mshr_tags_free_index,
    input logic tags_mshr_alloc_valid_t,
    input mshr_alloc_t tags_mshr_alloc_t,
    input logic tags_mshr_merge_valid_t,
    input mshr_t tags_mshr_merge_index_t,
    input logic tags_mshr_no_install_valid_t,
    input mshr_t tags_mshr_no_install_index_t,
    input mshr_t fill_mshr_index,
    input target_index_t fill_mshr_target_index,
    input logic fill_mshr_install_valid,
    input logic fill_mshr_release_valid,
    input logic fill_data_valid_d,
    input logic tags_memq_push_valid_t,
    input mem_request_t tags_memq_push_t,
    input logic mem_response_valid,
    input logic mem_response_ready,
    input mem_response_t mem_response,
    input logic fill_csr_protocol_error,
    input mshr_state_e mshr_state[NUM_MSHRS],
    input logic mshr_read_sent[NUM_MSHRS],
    input line_t mshr_line[NUM_MSHRS],
    input way_t mshr_way[NUM_MSHRS],
    input logic mshr_no_install[NUM_MSHRS],
    input target_count_t mshr_count[NUM_MSHRS],
    input way_state_e way_state[L1_SETS][L1_WAYS],
    input line_tag_t way_tag[L1_SETS][L1_WAYS],
    input mshr_t way_mshr[L1_SETS][L1_WAYS],
    input target_count_t way_count[L1_SETS][L1_WAYS],
    input logic way_no_install[L1_SETS][L1_WAYS]
    /* verilator lint_on UNUSEDSIGNAL */
);

  // assertions are disabled by the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */

  localparam int READS_W = 16;

  typedef logic [MSHR_TARGETS-1:0] targets_t;

  logic                   pending_unowned;
  logic                   waiting_unowned;
  logic                   copy_differs;
  logic                   count_over;
  logic     [READS_W-1:0] waiting_count;
  logic     [READS_W-1:0] reads_sent_q;
  logic                   stray_seen_q;
  logic                   holds_read_q;
  targets_t               served_q        [NUM_MSHRS];
  targets_t               counted;
  logic                   serve_twice;
  logic                   release_short;
  set_t                   entry_set;
  way_t                   entry_way;

  // ownership between PENDING ways and WAITING entries
  always_comb begin
    pending_unowned = 1'b0;
    copy_differs    = 1'b0;
    for (int set = 0; set < L1_SETS; set++) begin
      for (int way = 0; way < L1_WAYS; way++) begin
        if (way_state[set][way] == WAY_PENDING) begin
          if (mshr_state[way_mshr[set][way]] != MSHR_WAITING ||
              mshr_way[way_mshr[set][way]] != way_t'(way) ||
              mshr_line[way_mshr[set][way]] != {way_tag[set][way], set_t'(set)}) begin
            pending_unowned = 1'b1;
          end
          if (way_count[set][way] != mshr_count[way_mshr[set][way]] ||
              way_no_install[set][way] != mshr_no_install[way_mshr[set][way]]) begin
            copy_differs = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    waiting_unowned = 1'b0;
    waiting_count   = '0;
    count_over      = 1'b0;
    entry_set       = '0;
    entry_way       = '0;
    for (int entry = 0; entry < NUM_MSHRS; entry++) begin
      entry_set = mshr_line[entry][SET_W-1:0];
      entry_way = mshr_way[entry];
      if (mshr_state[entry] == MSHR_WAITING) begin
        waiting_count = waiting_count + 1'b1;
        if (way_state[entry_set][entry_way] != WAY_PENDING ||
            way_mshr[entry_set][entry_way] != mshr_t'(entry)) begin
          waiting_unowned = 1'b1;
        end
      end
      if (mshr_state[entry] != MSHR_FREE && mshr_count[entry] > target_count_t'(MSHR_TARGETS)) begin
        count_over = 1'b1;
      end
    end
  end

  // A read is outstanding from its push into the queue until its install, so the response
  // port and the fill register count too. A stray response makes the count meaningless.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_sent_q <= '0;
      stray_seen_q <= 1'b0;
      holds_read_q <= 1'b0;
    end else begin
      holds_read_q <= (holds_read_q && !fill_mshr_install_valid && !fill_csr_protocol_error) ||
          (mem_response_valid && mem_response_ready && !mem_response.write);
      reads_sent_q <= reads_sent_q +
          READS_W'(tags_memq_push_valid_t && !tags_memq_push_t.write) -
          READS_W'(mem_response_valid && mem_response_ready && !mem_response.write);
      if (fill_csr_protocol_error) stray_seen_q <= 1'b1;
    end
  end

  // targets served per entry, by index
  always_comb begin
    counted = '0;
    for (int target = 0; target < MSHR_TARGETS; target++) begin
      counted[target] = target_count_t'(target) < mshr_count[fill_mshr_index];
    end
  end

  assign serve_twice = fill_data_valid_d && served_q[fill_mshr_index][fill_mshr_target_index];
  assign release_short = fill_mshr_release_valid &&
      (served_q[fill_mshr_index] | ((fill_data_valid_d ? targets_t'(1) : '0) <<
      fill_mshr_target_index)) != counted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < NUM_MSHRS; entry++) served_q[entry] <= '0;
    end else begin
      for (int entry = 0; entry < NUM_MSHRS; entry++) begin
        if (tags_mshr_alloc_valid_t && tags_mshr_alloc_t.index == mshr_t'(entry)) begin
          served_q[entry] <= '0;
        end else if (fill_data_valid_d && fill_mshr_index == mshr_t'(entry)) begin
          served_q[entry][fill_mshr_target_index] <= 1'b1;
        end
      end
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

  a_pending_way_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !pending_unowned);

  a_waiting_entry_owns_way :
  assert property (@(posedge clk) disable iff (!rst_n) !waiting_unowned);

  a_way_copies :
  assert property (@(posedge clk) disable iff (!rst_n) !copy_differs);

  a_reads_equal_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || stray_seen_q)
    reads_sent_q + READS_W'(holds_read_q) == waiting_count);

  a_targets_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !count_over);

  a_target_served_once :
  assert property (@(posedge clk) disable iff (!rst_n) !serve_twice);

  a_served_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_data_valid_d |-> counted[fill_mshr_target_index]);

  a_release_all_served :
  assert property (@(posedge clk) disable iff (!rst_n) !release_short);

  // free pick
  a_free_pick_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    mshr_tags_free_valid |-> mshr_state[mshr_tags_free_index] == MSHR_FREE);

  a_free_pick_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    tags_mshr_alloc_valid_t ##1 out_of_reset_q |-> !mshr_tags_free_valid || mshr_tags_free_index != $past(
      tags_mshr_alloc_t.index
  ));

  a_alloc_picked :
  assert property (@(posedge clk) disable iff (!rst_n)
    tags_mshr_alloc_valid_t |->
      mshr_tags_free_valid && tags_mshr_alloc_t.index == mshr_tags_free_index);

  // updates
  a_merge_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    tags_mshr_merge_valid_t |->
      mshr_state[tags_mshr_merge_index_t] == MSHR_WAITING &&
      mshr_count[tags_mshr_merge_index_t] < target_count_t'(MSHR_TARGETS));

  a_no_install_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    tags_mshr_no_install_valid_t |-> mshr_state[tags_mshr_no_install_index_t] == MSHR_WAITING);

  a_install_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_mshr_install_valid |-> mshr_state[fill_mshr_index] == MSHR_WAITING);

  a_install_read_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_mshr_install_valid |-> mshr_read_sent[fill_mshr_index]);

  a_release_serving :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_mshr_release_valid |-> mshr_state[fill_mshr_index] == MSHR_SERVING);

  c_no_free_entry :
  cover property (@(posedge clk) disable iff (!rst_n) !mshr_tags_free_valid);

  c_targets_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    tags_mshr_merge_valid_t &&
      mshr_count[tags_mshr_merge_index_t] == target_count_t'(MSHR_TARGETS - 1));

  c_merge_at_install :
  cover property (@(posedge clk) disable iff (!rst_n)
    tags_mshr_merge_valid_t && fill_mshr_install_valid &&
      tags_mshr_merge_index_t == fill_mshr_index);

  c_alloc_and_release :
  cover property (@(posedge clk) disable iff (!rst_n)
    tags_mshr_alloc_valid_t && fill_mshr_release_valid);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gzws_lsu gzws_lsu_mshr_checker #(
    .NUM_WARPS   (NUM_WARPS),
    .WARP_WIDTH  (WARP_WIDTH),
    .NUM_LANES   (NUM_LANES),
    .NUM_REGS    (NUM_REGS),
    .L1_SETS     (L1_SETS),
    .L1_WAYS     (L1_WAYS),
    .NUM_MSHRS   (NUM_MSHRS),
    .MSHR_TARGETS(MSHR_TARGETS),
    .NUM_SLOTS   (NUM_SLOTS)
) u_mshr_checker (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .mshr_tags_free_valid        (mshr_tags_free_valid),
    .mshr_tags_free_index        (mshr_tags_free_index),
    .tags_mshr_alloc_valid_t     (tags_mshr_alloc_valid_t),
    .tags_mshr_alloc_t           (tags_mshr_alloc_t),
    .tags_mshr_merge_valid_t     (tags_mshr_merge_valid_t),
    .tags_mshr_merge_index_t     (tags_mshr_merge_index_t),
    .tags_mshr_no_install_valid_t(tags_mshr_no_install_valid_t),
    .tags_mshr_no_install_index_t(tags_mshr_no_install_index_t),
    .fill_mshr_index             (fill_mshr_index),
    .fill_mshr_target_index      (fill_mshr_target_index),
    .fill_mshr_install_valid     (fill_mshr_install_valid),
    .fill_mshr_release_valid     (fill_mshr_release_valid),
    .fill_data_valid_d           (fill_data_valid_d),
    .tags_memq_push_valid_t      (tags_memq_push_valid_t),
    .tags_memq_push_t            (tags_memq_push_t),
    .mem_response_valid          (mem_response_valid),
    .mem_response_ready          (mem_response_ready),
    .mem_response                (mem_response),
    .fill_csr_protocol_error     (fill_csr_protocol_error),
    .mshr_state                  (u_mshr.state_q),
    .mshr_read_sent              (u_mshr.read_sent_q),
    .mshr_line                   (u_mshr.line_q),
    .mshr_way                    (u_mshr.way_q),
    .mshr_no_install             (u_mshr.no_install_q),
    .mshr_count                  (u_mshr.count_q),
    .way_state                   (u_tags.state_q),
    .way_tag                     (u_tags.tag_q),
    .way_mshr                    (u_tags.way_mshr_q),
    .way_count                   (u_tags.way_count_q),
    .way_no_install              (u_tags.way_no_install_q)
);
