module gzws_ibuf_checker
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_REGS,
    `include "gzws_types.svh"
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   fetch_instr_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input fetch_instr_t                                           fetch_instr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                   fetch_ctrl_valid,
    input fetch_ctrl_t                                            fetch_ctrl,
    input logic                                                   fetch_credit_valid,
    input warp_t                                                  fetch_credit_warp,
    input logic                                                   reconv_ibuf_ctrl_valid,
    input fetch_ctrl_t                                            reconv_ibuf_ctrl,
    input logic                                                   sched_ibuf_pop_valid_s0,
    input warp_t                                                  sched_ibuf_pop_warp_s0,
    input errors_t                                                ibuf_csr_error,
    /* verilator lint_off UNUSEDSIGNAL */
    input errors_t                                                instr_error,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [NUM_WARPS-1:0]                           warp_write,
    input logic         [NUM_WARPS-1:0]                           head_valid_q,
    input logic         [NUM_WARPS-1:0]                           next_valid_q,
    input logic         [NUM_WARPS-1:0]                           flow_in_buffer,
    input logic         [NUM_WARPS-1:0]                           flow_out_q,
    input logic         [NUM_WARPS-1:0][$clog2(IBUF_DEPTH+1)-1:0] credit_held_q,
    input logic         [NUM_WARPS-1:0]                           release_request,
    input logic         [NUM_WARPS-1:0]                           release_grant,
    input logic                                                   pop_credit,
    input logic                                                   release_fire,
    input warp_t                                                  release_warp
);

  // Credits held by fetch, as seen at the port: reset by each presented command, spent by
  // each arriving instruction and refilled by each presented credit. A credit presented in
  // a cycle can be spent in that cycle. An instruction without a credit spends nothing, so
  // the count stays exact after a fetch model that broke the rule.
  int held_q[NUM_WARPS];
  int held_next[NUM_WARPS];
  logic [NUM_WARPS-1:0] credit_now;
  logic [NUM_WARPS-1:0] command_now;
  logic [NUM_WARPS-1:0] fetch_has_credit;
  logic [NUM_WARPS-1:0] held_behind_flow;
  logic [NUM_WARPS-1:0] over_committed;

  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      credit_now[warp] = fetch_credit_valid && fetch_credit_warp == warp_t'(warp);
      command_now[warp] = fetch_ctrl_valid && fetch_ctrl.warp == warp_t'(warp);
      fetch_has_credit[warp] = !command_now[warp] && held_q[warp] + int'(credit_now[warp]) > 0;
      held_behind_flow[warp] = fetch_instr.warp == warp_t'(warp) && credit_held_q[warp] != '0;

      held_next[warp] = held_q[warp] + int'(credit_now[warp]);
      if (command_now[warp]) begin
        held_next[warp] = fetch_ctrl.cmd == FETCH_STOP ? 0 : IBUF_DEPTH;
      end else if (fetch_instr_valid && fetch_instr.warp == warp_t'(warp) &&
                   fetch_has_credit[warp]) begin
        held_next[warp] = held_next[warp] - 1;
      end
      over_committed[warp] = held_q[warp] + int'(credit_held_q[warp]) + int'(head_valid_q[warp]) +
          int'(next_valid_q[warp]) + int'(credit_now[warp]) > IBUF_DEPTH;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        held_q[warp] <= 0;
      end
    end else begin
      held_q <= held_next;
    end
  end

  // cycles a warp has asked to return a held credit without a grant
  int release_wait_q[NUM_WARPS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        release_wait_q[warp] <= 0;
      end
    end else begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        if (!release_request[warp] || (release_fire && release_grant[warp])) begin
          release_wait_q[warp] <= 0;
        end else begin
          release_wait_q[warp] <= release_wait_q[warp] + 1;
        end
      end
    end
  end

  // entries
  a_entries_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) (next_valid_q & ~head_valid_q) == '0);

  a_pop_valid_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_ibuf_pop_valid_s0 |-> head_valid_q[sched_ibuf_pop_warp_s0]);

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
    reconv_ibuf_ctrl_valid |=> !head_valid_q[$past(
      reconv_ibuf_ctrl.warp
  )]);

  // credits
  a_credit_after_pop :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_credit_valid |-> ($past(
      pop_credit
  ) && $past(
      sched_ibuf_pop_warp_s0
  ) == fetch_credit_warp) || ($past(
      release_fire
  ) && $past(
      release_warp
  ) == fetch_credit_warp));

  // one grant per cycle in round-robin order, so two held credits are back within
  // 2 x NUM_WARPS cycles of the warp becoming ready
  generate
    for (genvar warp = 0; warp < NUM_WARPS; warp++) begin : g_release_wait
      a_release_within_turn :
      assert property (@(posedge clk) disable iff (!rst_n) release_wait_q[warp] < NUM_WARPS);
    end
  endgenerate

  a_release_every_owed_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) release_request != '0 |-> release_fire);

  a_release_after_flow :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_fire |-> !flow_in_buffer[release_warp] && !flow_out_q[release_warp]);

  c_credit_held :
  cover property (@(posedge clk) disable iff (!rst_n) credit_held_q != '0);

  c_credit_released :
  cover property (@(posedge clk) disable iff (!rst_n) release_fire);

  a_credit_not_with_command :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_ctrl_valid && fetch_credit_valid |-> fetch_ctrl.warp != fetch_credit_warp);

  a_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) over_committed == '0);

  a_write_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) (warp_write & ~fetch_has_credit) == '0);

  c_drop_with_credit_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    instr_error[ERR_FETCH_NO_ENTRY] && held_behind_flow != '0);

  // commands
  a_command_registered :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_ctrl_valid == $past(
      reconv_ibuf_ctrl_valid
  ) && (!fetch_ctrl_valid || fetch_ctrl == $past(
      reconv_ibuf_ctrl
  )));

  a_error_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ibuf_csr_error));

endmodule

bind gzws_ibuf gzws_ibuf_checker #(
    .NUM_WARPS (NUM_WARPS),
    .WARP_WIDTH(WARP_WIDTH),
    .NUM_LANES (NUM_LANES),
    .NUM_REGS  (NUM_REGS)
) u_ibuf_checker (.*);
