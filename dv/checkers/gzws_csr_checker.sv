module gzws_csr_checker
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_REGS,
    `include "gzws_types.svh"
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         apb_psel,
    input logic                         apb_penable,
    input logic                         apb_pwrite,
    input logic        [CSR_ADDR_W-1:0] apb_paddr,
    input logic        [          31:0] apb_pwdata,
    input logic                         apb_pready,
    input logic                         irq,
    input logic                         trap_valid_q,
    input trap_cause_e                  trap_cause_q,
    input warp_t                        trap_warp_q,
    input pc_t                          trap_pc_q,
    input errors_t                      error_q,
    input errors_t                      error_set,
    input logic        [           1:0] irq_enable_q
);

  // bus protocol
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !apb_penable |=> apb_psel && apb_penable);

  a_transfer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !(apb_penable && apb_pready) |=>
      $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ));

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && !apb_pready |=> apb_psel && apb_penable);

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_psel && apb_penable);

  a_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |=> !apb_pready);

  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !apb_penable ##1 apb_psel && apb_penable |-> !apb_pready ##1 apb_pready);

  // register state
  a_trap_fields_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
    !trap_valid_q |-> trap_cause_q == TRAP_NONE && trap_warp_q == '0 && trap_pc_q == '0);

  a_trap_cause_known :
  assert property (@(posedge clk) disable iff (!rst_n) trap_valid_q |-> trap_cause_q != TRAP_NONE);

  a_error_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) error_set != '0 |=> (error_q & $past(
      error_set
  )) == $past(
      error_set
  ));

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(
      (trap_valid_q && irq_enable_q[0]) || (error_q != '0 && irq_enable_q[1])
  ));

endmodule

bind gzws_csr gzws_csr_checker #(
    .NUM_WARPS (NUM_WARPS),
    .WARP_WIDTH(WARP_WIDTH),
    .NUM_LANES (NUM_LANES),
    .NUM_REGS  (NUM_REGS)
) u_csr_checker (.*);
