module gzws_lsu_data_checker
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
    input logic          clk,
    input logic          rst_n,
    // the checker looks at a few fields of each request
    /* verilator lint_off UNUSEDSIGNAL */
    input logic          tags_data_valid_d,
    input data_request_t tags_data_request_d,
    input logic          fill_data_valid_d,
    input data_request_t fill_data_request_d,
    input logic          data_gather_serve_valid_s,
    input serve_t        data_gather_serve_s,
    input logic          request_valid,
    input data_request_t request,
    input lanes_t        column_enable
    /* verilator lint_on UNUSEDSIGNAL */
);

  // assertions are disabled by the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */

  logic request_serve;

  assign request_serve = request_valid && request.serve;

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

  // one requester per cycle
  a_one_requester :
  assert property (@(posedge clk) disable iff (!rst_n) !(tags_data_valid_d && fill_data_valid_d));

  // request forms
  a_tags_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    tags_data_valid_d |-> tags_data_request_d.access && !tags_data_request_d.serve_words &&
      (tags_data_request_d.write ? !tags_data_request_d.serve && tags_data_request_d.columns != '0
                                 : tags_data_request_d.serve));

  a_fill_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_data_valid_d |-> fill_data_request_d.serve_words && (!fill_data_request_d.access ||
      (fill_data_request_d.write && fill_data_request_d.columns == '1)));

  a_serve_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
    request_serve |-> request.target.lanes != '0);

  a_idle_array :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(request_valid && request.access) |-> column_enable == '0);

  // S follows D by one cycle
  a_serve_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    request_serve ##1 out_of_reset_q |-> data_gather_serve_valid_s && data_gather_serve_s.target == $past(
      request.target
  ));

  a_no_serve :
  assert property (@(posedge clk) disable iff (!rst_n)
    !request_serve ##1 out_of_reset_q |-> !data_gather_serve_valid_s);

  a_serve_words :
  assert property (@(posedge clk) disable iff (!rst_n)
    request_serve && request.serve_words ##1 out_of_reset_q |-> data_gather_serve_s.line_data == $past(
      request.words
  ));

  c_fill_then_hit :
  cover property (@(posedge clk) disable iff (!rst_n) fill_data_valid_d ##1 tags_data_valid_d);

  c_hits_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
    tags_data_valid_d && !tags_data_request_d.write [* 4]);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gzws_lsu_data gzws_lsu_data_checker #(
    .NUM_WARPS   (NUM_WARPS),
    .WARP_WIDTH  (WARP_WIDTH),
    .NUM_LANES   (NUM_LANES),
    .NUM_REGS    (NUM_REGS),
    .L1_SETS     (L1_SETS),
    .L1_WAYS     (L1_WAYS),
    .NUM_MSHRS   (NUM_MSHRS),
    .MSHR_TARGETS(MSHR_TARGETS),
    .NUM_SLOTS   (NUM_SLOTS)
) u_data_checker (.*);
