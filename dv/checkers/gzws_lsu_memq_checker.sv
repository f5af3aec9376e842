module gzws_lsu_memq_checker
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
    parameter int MEM_QUEUE_DEPTH,
    parameter int QUEUE_COUNT_W,
    parameter int OUTSTANDING_W,
    `include "gzws_types.svh",
    `include "gzws_lsu_types.svh"
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             tags_memq_push_valid_t,
    // the line of a request is not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input mem_request_t                     tags_memq_push_t,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             memq_tags_space,
    input logic                             mem_request_valid,
    input logic                             mem_request_ready,
    input mem_request_t                     mem_request,
    input logic                             fill_memq_ack_valid,
    input logic                             fill_memq_ack_error,
    input logic                             memq_csr_write_error,
    input logic                             memq_csr_protocol_error,
    input logic                             memq_csr_busy,
    input logic         [QUEUE_COUNT_W-1:0] queue_count,
    input logic         [OUTSTANDING_W-1:0] writes_outstanding_q,
    input logic                             request_sent,
    input logic                             write_sent,
    input logic                             write_blocked,
    input logic                             ack_taken
);

  // assertions are disabled by the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */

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

  // pushes from T
  a_push_with_space :
  assert property (@(posedge clk) disable iff (!rst_n) tags_memq_push_valid_t |-> memq_tags_space);

  a_space_from_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    memq_tags_space == (queue_count < QUEUE_COUNT_W'(MEM_QUEUE_DEPTH)));

  a_read_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    tags_memq_push_valid_t && !tags_memq_push_t.write |->
      tags_memq_push_t.word_mask == '0 && tags_memq_push_t.data == '0);

  a_write_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    tags_memq_push_valid_t && tags_memq_push_t.write |->
      tags_memq_push_t.mshr == '0 && tags_memq_push_t.word_mask != '0);

  // queue occupancy
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_count <= QUEUE_COUNT_W'(MEM_QUEUE_DEPTH));

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 out_of_reset_q |-> queue_count == $past(
      queue_count
  ) + QUEUE_COUNT_W'($past(
      tags_memq_push_valid_t
  )) - QUEUE_COUNT_W'($past(
      request_sent
  )));

  // request handshake
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_request_valid && !mem_request_ready ##1 out_of_reset_q |-> mem_request_valid && $stable(
      mem_request
  ));

  a_request_when_queued :
  assert property (@(posedge clk) disable iff (!rst_n) mem_request_valid |-> queue_count != '0);

  // write acknowledges
  a_write_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_sent |-> writes_outstanding_q < OUTSTANDING_W'(WRITES_OUTSTANDING_MAX));

  a_outstanding_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 out_of_reset_q |-> writes_outstanding_q == $past(
      writes_outstanding_q
  ) + OUTSTANDING_W'($past(
      write_sent
  )) - OUTSTANDING_W'($past(
      ack_taken
  )));

  a_protocol_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    memq_csr_protocol_error == (fill_memq_ack_valid && writes_outstanding_q == '0));

  a_write_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    memq_csr_write_error == (ack_taken && fill_memq_ack_error));

  a_busy_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    memq_csr_busy == (queue_count != '0 || writes_outstanding_q != '0));

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) !memq_tags_space);

  c_push_and_send :
  cover property (@(posedge clk) disable iff (!rst_n) tags_memq_push_valid_t && request_sent);

  c_write_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n) write_blocked);

  c_ack_and_write :
  cover property (@(posedge clk) disable iff (!rst_n) ack_taken && write_sent);

  c_protocol_error :
  cover property (@(posedge clk) disable iff (!rst_n) memq_csr_protocol_error);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gzws_lsu_memq gzws_lsu_memq_checker #(
    .NUM_WARPS      (NUM_WARPS),
    .WARP_WIDTH     (WARP_WIDTH),
    .NUM_LANES      (NUM_LANES),
    .NUM_REGS       (NUM_REGS),
    .L1_SETS        (L1_SETS),
    .L1_WAYS        (L1_WAYS),
    .NUM_MSHRS      (NUM_MSHRS),
    .MSHR_TARGETS   (MSHR_TARGETS),
    .NUM_SLOTS      (NUM_SLOTS),
    .MEM_QUEUE_DEPTH(MEM_QUEUE_DEPTH),
    .QUEUE_COUNT_W  (QUEUE_COUNT_W),
    .OUTSTANDING_W  (OUTSTANDING_W)
) u_memq_checker (.*);
