module gzws_lsu_tags_checker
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
    input logic coalesce_tags_valid_c,
    input access_t coalesce_tags_access_c,
    input logic tags_coalesce_ready,
    input logic [1:0] buffer_count,
    input logic buffer_pop,
    input access_t lookup_access,
    input logic hit_valid,
    input logic hit_pending,
    input logic match_no_install,
    input logic install_line,
    input outcome_e tags_csr_outcome,
    input logic mshr_tags_free_valid,
    input logic tags_mshr_alloc_valid_t,
    input logic tags_mshr_merge_valid_t,
    input logic tags_mshr_no_install_valid_t,
    input logic memq_tags_space,
    input logic tags_memq_push_valid_t,
    input mem_request_t tags_memq_push_t,
    input logic tags_gather_done_valid_t,
    input logic fill_tags_install_valid,
    input set_t fill_tags_install_set,
    input way_t fill_tags_install_way,
    input line_t fill_tags_install_line,
    input logic fill_tags_d_hold,
    input logic tags_data_valid_d,
    input data_request_t tags_data_request_d,
    input logic fill_data_valid_d,
    input logic csr_tags_invalidate,
    input way_state_e way_state[L1_SETS][L1_WAYS],
    input line_tag_t way_tag[L1_SETS][L1_WAYS]
    /* verilator lint_on UNUSEDSIGNAL */
);

  // assertions are disabled by the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */

  logic store;
  logic stalled;
  logic hit;
  logic any_pending;
  logic line_twice;

  assign store = lookup_access.write;
  assign stalled = is_stall(tags_csr_outcome);
  assign hit = tags_csr_outcome inside {OUTCOME_LOAD_HIT, OUTCOME_STORE_HIT};

  always_comb begin
    any_pending = 1'b0;
    line_twice  = 1'b0;
    for (int set = 0; set < L1_SETS; set++) begin
      for (int way = 0; way < L1_WAYS; way++) begin
        if (way_state[set][way] == WAY_PENDING) any_pending = 1'b1;
        for (int other = way + 1; other < L1_WAYS; other++) begin
          if (way_state[set][way] != WAY_INVALID && way_state[set][other] != WAY_INVALID &&
              way_tag[set][way] == way_tag[set][other]) begin
            line_twice = 1'b1;
          end
        end
      end
    end
  end

  // Set at the first edge after a reset, however short. Verilator does not always disable a
  // property at an edge inside a reset that began within the cycle, so every property that
  // looks back across a reset is gated by this flop rather than by $past(rst_n).
  logic out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // buffer before T
  a_ready_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) tags_coalesce_ready |-> buffer_count <= 2'd1);

  a_ready_registered :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q |-> tags_coalesce_ready == (buffer_count <= 2'd1));

  a_buffer_range :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_count <= 2'd2);

  a_buffer_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 out_of_reset_q |-> buffer_count == $past(
      buffer_count
  ) + 2'($past(
      coalesce_tags_valid_c && tags_coalesce_ready
  )) - 2'($past(
      buffer_pop
  )));

  a_stalled_head_held :
  assert property (@(posedge clk) disable iff (!rst_n) stalled ##1 out_of_reset_q |-> buffer_count != '0 && $stable(
      lookup_access
  ));

  a_idle_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    (buffer_count == '0) == (tags_csr_outcome == OUTCOME_IDLE));

  // stall causes
  a_store_stall_causes :
  assert property (@(posedge clk) disable iff (!rst_n)
    store && stalled |->
      tags_csr_outcome inside {OUTCOME_STALL_INSTALL, OUTCOME_STALL_FILL, OUTCOME_STALL_QUEUE});

  a_store_pending_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_count != '0 && store && hit_pending && !install_line && memq_tags_space |->
      tags_csr_outcome == OUTCOME_STORE_PENDING);

  a_fill_stall_on_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
    tags_csr_outcome == OUTCOME_STALL_FILL |-> hit_valid && fill_tags_d_hold);

  a_install_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
    tags_csr_outcome == OUTCOME_STALL_INSTALL |->
      install_line && (store || match_no_install));

  a_no_install_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
    tags_csr_outcome == OUTCOME_STALL_NO_INSTALL |-> !store && hit_pending && match_no_install);

  a_load_merges :
  assert property (@(posedge clk) disable iff (!rst_n)
    tags_csr_outcome == OUTCOME_LOAD_MERGE |-> hit_pending && !match_no_install);

  // requests of T
  a_push_with_space :
  assert property (@(posedge clk) disable iff (!rst_n) tags_memq_push_valid_t |-> memq_tags_space);

  a_push_every_store :
  assert property (@(posedge clk) disable iff (!rst_n)
    tags_memq_push_valid_t == (buffer_pop && (store || tags_csr_outcome == OUTCOME_LOAD_MISS)));

  a_alloc_with_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    tags_mshr_alloc_valid_t |-> mshr_tags_free_valid);

  a_one_mshr_update :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {tags_mshr_alloc_valid_t, tags_mshr_merge_valid_t, tags_mshr_no_install_valid_t}
  ));

  a_done_for_stores :
  assert property (@(posedge clk) disable iff (!rst_n)
    tags_gather_done_valid_t |-> buffer_pop && store && lookup_access.last);

  // data array
  a_data_after_hit :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 out_of_reset_q |-> tags_data_valid_d == $past(
      hit
  ));

  a_data_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(tags_data_valid_d && fill_data_valid_d));

  a_data_hit_valid_way :
  assert property (@(posedge clk) disable iff (!rst_n)
    tags_data_valid_d |->
      way_state[tags_data_request_d.set][tags_data_request_d.way] == WAY_VALID);

  // way state
  a_line_in_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) !line_twice);

  a_install_into_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_tags_install_valid |->
      way_state[fill_tags_install_set][fill_tags_install_way] == WAY_PENDING &&
      way_tag[fill_tags_install_set][fill_tags_install_way] ==
      fill_tags_install_line[LINE_W-1:SET_W] &&
      fill_tags_install_line[SET_W-1:0] == fill_tags_install_set);

  a_invalidate_when_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_tags_invalidate |-> buffer_count == '0 && !any_pending);

  // every row of the outcome table
  c_load_hit :
  cover property (@(posedge clk) disable iff (!rst_n) tags_csr_outcome == OUTCOME_LOAD_HIT);
  c_load_merge :
  cover property (@(posedge clk) disable iff (!rst_n) tags_csr_outcome == OUTCOME_LOAD_MERGE);
  c_load_miss :
  cover property (@(posedge clk) disable iff (!rst_n) tags_csr_outcome == OUTCOME_LOAD_MISS);
  c_store_hit :
  cover property (@(posedge clk) disable iff (!rst_n) tags_csr_outcome == OUTCOME_STORE_HIT);
  c_store_miss :
  cover property (@(posedge clk) disable iff (!rst_n) tags_csr_outcome == OUTCOME_STORE_MISS);
  c_store_pending :
  cover property (@(posedge clk) disable iff (!rst_n) tags_csr_outcome == OUTCOME_STORE_PENDING);
  c_stall_install :
  cover property (@(posedge clk) disable iff (!rst_n) tags_csr_outcome == OUTCOME_STALL_INSTALL);
  c_stall_fill :
  cover property (@(posedge clk) disable iff (!rst_n) tags_csr_outcome == OUTCOME_STALL_FILL);
  c_stall_no_install :
  cover property (@(posedge clk) disable iff (!rst_n) tags_csr_outcome == OUTCOME_STALL_NO_INSTALL);
  c_stall_targets :
  cover property (@(posedge clk) disable iff (!rst_n) tags_csr_outcome == OUTCOME_STALL_TARGETS);
  c_stall_mshrs :
  cover property (@(posedge clk) disable iff (!rst_n) tags_csr_outcome == OUTCOME_STALL_MSHRS);
  c_stall_ways :
  cover property (@(posedge clk) disable iff (!rst_n) tags_csr_outcome == OUTCOME_STALL_WAYS);
  c_stall_queue :
  cover property (@(posedge clk) disable iff (!rst_n) tags_csr_outcome == OUTCOME_STALL_QUEUE);

  // meetings at the install cycle
  c_merge_at_install :
  cover property (@(posedge clk) disable iff (!rst_n)
    tags_csr_outcome == OUTCOME_LOAD_MERGE && install_line);
  c_store_waits_install :
  cover property (@(posedge clk) disable iff (!rst_n)
    tags_csr_outcome == OUTCOME_STALL_INSTALL && store);
  c_store_pending_before_install :
  cover property (@(posedge clk) disable iff (!rst_n)
    tags_csr_outcome == OUTCOME_STORE_PENDING ##1 fill_tags_install_valid);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gzws_lsu gzws_lsu_tags_checker #(
    .NUM_WARPS   (NUM_WARPS),
    .WARP_WIDTH  (WARP_WIDTH),
    .NUM_LANES   (NUM_LANES),
    .NUM_REGS    (NUM_REGS),
    .L1_SETS     (L1_SETS),
    .L1_WAYS     (L1_WAYS),
    .NUM_MSHRS   (NUM_MSHRS),
    .MSHR_TARGETS(MSHR_TARGETS),
    .NUM_SLOTS   (NUM_SLOTS)
) u_tags_checker (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .coalesce_tags_valid_c       (coalesce_tags_valid_c),
    .coalesce_tags_access_c      (coalesce_tags_access_c),
    .tags_coalesce_ready         (tags_coalesce_ready),
    .buffer_count                (u_tags.buffer_count_q),
    .buffer_pop                  (u_tags.buffer_pop),
    .lookup_access               (u_tags.lookup_access_t),
    .hit_valid                   (u_tags.hit_valid_t),
    .hit_pending                 (u_tags.hit_pending_t),
    .match_no_install            (u_tags.match_no_install_t),
    .install_line                (u_tags.install_line_t),
    .tags_csr_outcome            (tags_csr_outcome),
    .mshr_tags_free_valid        (mshr_tags_free_valid),
    .tags_mshr_alloc_valid_t     (tags_mshr_alloc_valid_t),
    .tags_mshr_merge_valid_t     (tags_mshr_merge_valid_t),
    .tags_mshr_no_install_valid_t(tags_mshr_no_install_valid_t),
    .memq_tags_space             (memq_tags_space),
    .tags_memq_push_valid_t      (tags_memq_push_valid_t),
    .tags_memq_push_t            (tags_memq_push_t),
    .tags_gather_done_valid_t    (tags_gather_done_valid_t),
    .fill_tags_install_valid     (fill_tags_install_valid),
    .fill_tags_install_set       (fill_tags_install_set),
    .fill_tags_install_way       (fill_tags_install_way),
    .fill_tags_install_line      (fill_tags_install_line),
    .fill_tags_d_hold            (fill_tags_d_hold),
    .tags_data_valid_d           (tags_data_valid_d),
    .tags_data_request_d         (tags_data_request_d),
    .fill_data_valid_d           (fill_data_valid_d),
    .csr_tags_invalidate         (csr_tags_invalidate),
    .way_state                   (u_tags.state_q),
    .way_tag                     (u_tags.tag_q)
);
