module gzws_lsu_csr_checker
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
    parameter int NUM_COUNTERS,
    parameter int NUM_ERROR_EVENTS,
    `include "gzws_types.svh",
    `include "gzws_lsu_types.svh"
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            apb_psel,
    input logic                                            apb_penable,
    input logic                                            apb_pwrite,
    input logic         [      CSR_ADDR_W-1:0]             apb_paddr,
    input logic         [                31:0]             apb_pwdata,
    input logic         [                31:0]             apb_prdata,
    input logic                                            apb_pready,
    input logic                                            apb_pslverr,
    input logic                                            irq,
    input logic                                            addr_csr_busy,
    input logic                                            gather_csr_busy,
    input logic                                            mshr_csr_busy,
    input logic                                            fill_csr_busy,
    input logic                                            csr_addr_hold,
    input logic                                            csr_tags_invalidate,
    input logic                                            invalidating_q,
    input logic                                            write,
    input logic                                            write_error_status,
    input logic                                            error_valid_q,
    input logic                                            error_overflow_q,
    input error_cause_e                                    error_cause_q,
    input line_t                                           error_line_q,
    input error_bits_t                                     error_q,
    input error_bits_t                                     error_set,
    input error_bits_t                                     irq_enable_q,
    input logic         [NUM_ERROR_EVENTS-1:0]             error_events,
    input logic         [    NUM_COUNTERS-1:0]             counter_selected,
    input logic         [    NUM_COUNTERS-1:0]             counter_event,
    input logic         [    NUM_COUNTERS-1:0][DATA_W-1:0] counter_q
);

  logic units_idle;

  assign units_idle = !addr_csr_busy && !gather_csr_busy && !mshr_csr_busy && !fill_csr_busy;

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

  // bus protocol
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !apb_penable ##1 out_of_reset_q |-> apb_psel && apb_penable);

  a_transfer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !(apb_penable && apb_pready) ##1 out_of_reset_q |->
      $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ));

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && !apb_pready ##1 out_of_reset_q |-> apb_psel && apb_penable);

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_psel && apb_penable);

  a_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready ##1 out_of_reset_q |-> !apb_pready);

  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !apb_penable ##1 apb_psel && apb_penable |-> !apb_pready ##1 apb_pready);

  // from the second edge in reset, because a reset that starts at time zero may give no edge
  a_no_ready_in_reset :
  assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> !apb_pready && !apb_pslverr && apb_prdata == '0);

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_pready && apb_pslverr |-> apb_prdata == '0);

  a_write_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_pready && apb_pwrite |-> apb_prdata == '0);

  // invalidation
  a_hold_is_state :
  assert property (@(posedge clk) disable iff (!rst_n) csr_addr_hold == invalidating_q);

  a_invalidate_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_tags_invalidate == (invalidating_q && $past(
      invalidating_q
  ) && !$past(
      csr_tags_invalidate
  ) && units_idle));

  a_invalidate_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_tags_invalidate ##1 out_of_reset_q |-> !invalidating_q && !csr_tags_invalidate);

  a_invalidating_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    invalidating_q && !csr_tags_invalidate ##1 out_of_reset_q |-> invalidating_q);

  // error record
  a_error_fields_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
    !error_valid_q |-> error_cause_q == CAUSE_NONE && error_line_q == '0);

  a_error_cause_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    error_valid_q |-> error_cause_q inside {CAUSE_READ, CAUSE_WRITE, CAUSE_PROTOCOL, CAUSE_OPCODE});

  a_error_line_of_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    error_cause_q != CAUSE_READ |-> error_line_q == '0);

  a_error_record_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    error_valid_q && !(write_error_status && apb_pwdata[0]) ##1 out_of_reset_q |->
      error_valid_q && $stable(
      error_cause_q
  ) && $stable(
      error_line_q
  ));

  a_error_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) error_events != '0 ##1 out_of_reset_q |-> error_valid_q);

  a_error_several_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !$onehot0(
      error_events
  ) ##1 out_of_reset_q |-> error_overflow_q);

  a_error_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) error_set != '0 ##1 out_of_reset_q |-> (error_q & $past(
      error_set
  )) == $past(
      error_set
  ));

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 out_of_reset_q |-> irq == $past(
      (error_q & irq_enable_q) != '0
  ));

  // counters
  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter
    a_counter_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
      write && counter_selected[index] ##1 out_of_reset_q |-> counter_q[index] == '0);

    a_counter_step :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(write && counter_selected[index]) ##1 out_of_reset_q |->
        counter_q[index] == $past(
        counter_q[index]
    ) + DATA_W'($past(
        counter_event[index]
    )));
  end

  // cover points
  c_invalidate_after_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
    invalidating_q && !units_idle ##1 csr_tags_invalidate);

  c_several_errors :
  cover property (@(posedge clk) disable iff (!rst_n) !$onehot0(error_events));

  c_record_and_clear :
  cover property (@(posedge clk) disable iff (!rst_n)
    error_valid_q && write_error_status && apb_pwdata[0] && error_events != '0);

  c_count_and_clear :
  cover property (@(posedge clk) disable iff (!rst_n)
    write && (counter_event & counter_selected) != '0);

endmodule

bind gzws_lsu_csr gzws_lsu_csr_checker #(
    .NUM_WARPS       (NUM_WARPS),
    .WARP_WIDTH      (WARP_WIDTH),
    .NUM_LANES       (NUM_LANES),
    .NUM_REGS        (NUM_REGS),
    .L1_SETS         (L1_SETS),
    .L1_WAYS         (L1_WAYS),
    .NUM_MSHRS       (NUM_MSHRS),
    .MSHR_TARGETS    (MSHR_TARGETS),
    .NUM_SLOTS       (NUM_SLOTS),
    .NUM_COUNTERS    (NUM_COUNTERS),
    .NUM_ERROR_EVENTS(NUM_ERROR_EVENTS)
) u_csr_checker (.*);
