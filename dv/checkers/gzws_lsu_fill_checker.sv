module gzws_lsu_fill_checker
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
    input logic mem_response_valid,
    input logic mem_response_ready,
    input mem_response_t mem_response,
    input logic fill_busy,
    input logic fill_mshr_install_valid,
    input logic fill_mshr_release_valid,
    input logic mshr_fill_no_install,
    input logic fill_tags_install_valid,
    input set_t fill_tags_install_set,
    input way_t fill_tags_install_way,
    input logic fill_tags_install_keep,
    input logic fill_tags_d_hold,
    input logic fill_data_valid_d,
    input data_request_t fill_data_request_d,
    input logic tags_data_valid_d,
    input logic fill_memq_ack_valid,
    input logic fill_memq_ack_error,
    input logic fill_csr_read_error,
    input logic fill_csr_protocol_error,
    input logic fill_csr_busy,
    input way_state_e way_state[L1_SETS][L1_WAYS]
    /* verilator lint_on UNUSEDSIGNAL */
);

  // assertions are disabled by the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */

  localparam int BUSY_LIMIT = MSHR_TARGETS + 1;
  localparam int BUSY_W = $clog2(BUSY_LIMIT + 2);

  logic              read_take;
  logic              ack_take;
  logic [BUSY_W-1:0] busy_cycles_q;

  assign read_take = mem_response_valid && mem_response_ready && !mem_response.write;
  assign ack_take  = mem_response_valid && mem_response_ready && mem_response.write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_cycles_q <= '0;
    end else if (!fill_busy) begin
      busy_cycles_q <= '0;
    end else if (busy_cycles_q != '1) begin
      busy_cycles_q <= busy_cycles_q + 1'b1;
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

  // response port
  a_ready_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) mem_response_ready |-> !fill_busy);

  a_ready_after_free :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q && !fill_busy |-> mem_response_ready);

  a_take_loads_register :
  assert property (@(posedge clk) disable iff (!rst_n) read_take ##1 out_of_reset_q |-> fill_busy);

  a_ack_registered :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 out_of_reset_q |-> fill_memq_ack_valid == $past(
      ack_take
  ) && fill_memq_ack_error == $past(
      ack_take && mem_response.error
  ));

  a_busy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) busy_cycles_q <= BUSY_W'(BUSY_LIMIT));

  // install two cycles after the take, unless the response named an entry not waiting
  a_install_after_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_take ##1 out_of_reset_q ##1 out_of_reset_q |-> fill_tags_install_valid || $past(
      fill_csr_protocol_error
  ));

  a_install_to_mshr :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_tags_install_valid == fill_mshr_install_valid);

  // data array
  a_hold_before_use :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q && fill_data_valid_d |-> $past(
      fill_tags_d_hold
  ));

  a_data_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(tags_data_valid_d && fill_data_valid_d));

  a_install_uses_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_tags_install_valid |-> fill_data_valid_d && fill_data_request_d.write);

  a_serve_from_register :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_data_valid_d |-> fill_data_request_d.serve && fill_data_request_d.serve_words);

  // way left by the install
  a_no_install_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_tags_install_valid && mshr_fill_no_install ##1 out_of_reset_q |-> way_state[$past(
      fill_tags_install_set
  )][$past(
      fill_tags_install_way
  )] != WAY_VALID);

  a_install_state :
  assert property (@(posedge clk) disable iff (!rst_n) fill_tags_install_valid ##1 out_of_reset_q |-> way_state[$past(
      fill_tags_install_set
  )][$past(
      fill_tags_install_way
  )] == ($past(
      fill_tags_install_keep
  ) ? WAY_VALID : WAY_INVALID));

  a_error_not_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_csr_read_error |-> fill_tags_install_valid && !fill_tags_install_keep);

  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) fill_csr_protocol_error);

  c_install_no_install :
  cover property (@(posedge clk) disable iff (!rst_n)
    fill_tags_install_valid && mshr_fill_no_install);

  c_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) fill_csr_read_error);

  c_ack_error :
  cover property (@(posedge clk) disable iff (!rst_n) fill_memq_ack_valid && fill_memq_ack_error);

  c_take_after_release :
  cover property (@(posedge clk) disable iff (!rst_n) fill_mshr_release_valid ##1 read_take);

  c_longest_fill :
  cover property (@(posedge clk) disable iff (!rst_n) busy_cycles_q == BUSY_W'(BUSY_LIMIT));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gzws_lsu gzws_lsu_fill_checker #(
    .NUM_WARPS   (NUM_WARPS),
    .WARP_WIDTH  (WARP_WIDTH),
    .NUM_LANES   (NUM_LANES),
    .NUM_REGS    (NUM_REGS),
    .L1_SETS     (L1_SETS),
    .L1_WAYS     (L1_WAYS),
    .NUM_MSHRS   (NUM_MSHRS),
    .MSHR_TARGETS(MSHR_TARGETS),
    .NUM_SLOTS   (NUM_SLOTS)
) u_fill_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .mem_response_valid     (mem_response_valid),
    .mem_response_ready     (mem_response_ready),
    .mem_response           (mem_response),
    .fill_busy              (fill_csr_busy),
    .fill_mshr_install_valid(fill_mshr_install_valid),
    .fill_mshr_release_valid(fill_mshr_release_valid),
    .mshr_fill_no_install   (mshr_fill_no_install),
    .fill_tags_install_valid(fill_tags_install_valid),
    .fill_tags_install_set  (fill_tags_install_set),
    .fill_tags_install_way  (fill_tags_install_way),
    .fill_tags_install_keep (fill_tags_install_keep),
    .fill_tags_d_hold       (fill_tags_d_hold),
    .fill_data_valid_d      (fill_data_valid_d),
    .fill_data_request_d    (fill_data_request_d),
    .tags_data_valid_d      (tags_data_valid_d),
    .fill_memq_ack_valid    (fill_memq_ack_valid),
    .fill_memq_ack_error    (fill_memq_ack_error),
    .fill_csr_read_error    (fill_csr_read_error),
    .fill_csr_protocol_error(fill_csr_protocol_error),
    .fill_csr_busy          (fill_csr_busy),
    .way_state              (u_tags.state_q)
);
