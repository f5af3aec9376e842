module gzws_ibuf
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_REGS,
    `include "gzws_types.svh"
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         fetch_instr_valid,
    input  fetch_instr_t                 fetch_instr,
    output logic                         fetch_ctrl_valid,
    output fetch_ctrl_t                  fetch_ctrl,
    output logic                         fetch_credit_valid,
    output warp_t                        fetch_credit_warp,
    input  logic                         reconv_ibuf_ctrl_valid,
    input  fetch_ctrl_t                  reconv_ibuf_ctrl,
    input  logic                         sched_ibuf_pop_valid_s0,
    input  warp_t                        sched_ibuf_pop_warp_s0,
    input  logic         [NUM_WARPS-1:0] reconv_sched_ready,
    output logic         [NUM_WARPS-1:0] ibuf_head_valid,
    output instr_t       [NUM_WARPS-1:0] ibuf_head_instr,
    output errors_t                      ibuf_csr_error
);

  localparam int HELD_W = $clog2(IBUF_DEPTH + 1);

  typedef logic [HELD_W-1:0] held_t;

  typedef enum logic [1:0] {
    WARP_IDLE    = 2'd0,
    WARP_RUNNING = 2'd1,
    WARP_STOPPED = 2'd2
  } warp_state_e;

  // per-warp state
  warp_state_e [NUM_WARPS-1:0] warp_state_q;
  logic        [NUM_WARPS-1:0] head_valid_q;
  logic        [NUM_WARPS-1:0] next_valid_q;
  instr_t      [NUM_WARPS-1:0] head_instr_q;
  instr_t      [NUM_WARPS-1:0] next_instr_q;

  logic                        fetch_ctrl_valid_q;
  fetch_ctrl_t                 fetch_ctrl_q;
  logic                        fetch_credit_valid_q;
  warp_t                       fetch_credit_warp_q;
  errors_t                     ibuf_csr_error_q;

  // arriving instruction
  warp_t                       instr_warp;
  logic                        instr_warp_exists;
  logic                        instr_in_flush;
  logic                        instr_credit;
  logic                        instr_live;
  logic        [NUM_WARPS-1:0] instr_decode;
  logic        [NUM_WARPS-1:0] pop_decode;
  warp_state_e                 instr_state;
  logic                        instr_accept;
  errors_t                     instr_error;

  // per-warp controls
  logic                        pop_valid;
  logic                        pop_flushed;
  logic        [NUM_WARPS-1:0] warp_flush;
  logic        [NUM_WARPS-1:0] warp_pop;
  logic        [NUM_WARPS-1:0] warp_write;
  logic        [NUM_WARPS-1:0] head_load;
  logic        [NUM_WARPS-1:0] head_from_next;
  logic        [NUM_WARPS-1:0] next_load;
  logic        [NUM_WARPS-1:0] entry_update;
  logic        [NUM_WARPS-1:0] head_valid_d;
  logic        [NUM_WARPS-1:0] next_valid_d;

  // credits held behind control flow
  logic        [NUM_WARPS-1:0] head_flow;
  logic        [NUM_WARPS-1:0] next_flow;
  logic        [NUM_WARPS-1:0] flow_in_buffer;
  logic        [NUM_WARPS-1:0] flow_out_q;
  logic        [NUM_WARPS-1:0] flow_fresh_q;
  logic        [NUM_WARPS-1:0] flow_pop;
  held_t       [NUM_WARPS-1:0] credit_held_q;
  logic                        pop_hold;
  logic                        pop_credit;
  logic                        pop_deferred;
  logic        [NUM_WARPS-1:0] held_add;
  logic        [NUM_WARPS-1:0] held_return;
  logic        [NUM_WARPS-1:0] release_request;
  logic        [NUM_WARPS-1:0] release_grant;
  logic                        release_any;
  warp_t                       release_warp;
  logic                        release_fire;

  function automatic logic is_flow(unit_e unit, logic [OPCODE_W-1:0] opcode, logic branch);
    return (unit == UNIT_ALU && branch) ||
        (unit == UNIT_CTRL && opcode != CTRL_NOP && opcode != CTRL_BAR);
  endfunction

  // A pop is honored only on a valid head, so a stray pick never returns a credit that
  // the fetch model does not owe.
  assign pop_valid = sched_ibuf_pop_valid_s0 && (pop_decode & head_valid_q) != '0;
  assign pop_flushed = reconv_ibuf_ctrl_valid && reconv_ibuf_ctrl.warp == sched_ibuf_pop_warp_s0;

  // Instructions are dropped without error in the request and presentation cycles of a
  // control command for their warp, because fetch may still send the old stream then.
  assign instr_warp = fetch_instr.warp;
  assign instr_in_flush = (reconv_ibuf_ctrl_valid && reconv_ibuf_ctrl.warp == instr_warp) ||
      (fetch_ctrl_valid_q && fetch_ctrl_q.warp == instr_warp);
  assign instr_warp_exists = instr_decode != '0;

  // lookups by decode, so a warp index past NUM_WARPS matches nothing
  always_comb begin
    instr_state = WARP_IDLE;
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      instr_decode[warp] = instr_warp == warp_t'(warp);
      pop_decode[warp]   = sched_ibuf_pop_warp_s0 == warp_t'(warp);
      if (instr_decode[warp]) begin
        instr_state = warp_state_q[warp];
      end
    end
  end

  // A warp has a credit while its valid entries and held credits, at the start of the
  // cycle, are fewer than IBUF_DEPTH. A pop in this cycle or a credit held behind control
  // flow is no credit of the fetch model's, so neither makes room.
  always_comb begin
    instr_credit = 1'b0;
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      if (instr_decode[warp]) begin
        instr_credit = int'(head_valid_q[warp]) + int'(next_valid_q[warp]) +
            int'(credit_held_q[warp]) < IBUF_DEPTH;
      end
    end
  end

  assign instr_live   = fetch_instr_valid && instr_warp_exists && !instr_in_flush;
  assign instr_accept = instr_live && instr_state == WARP_RUNNING && instr_credit;

  always_comb begin
    instr_error = '0;
    instr_error[ERR_FETCH_NO_ENTRY] = instr_live && instr_state == WARP_RUNNING && !instr_credit;
    instr_error[ERR_FETCH_DEAD_WARP] = fetch_instr_valid &&
        (!instr_warp_exists || (!instr_in_flush && instr_state == WARP_IDLE));
  end

  // entry moves
  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      warp_flush[warp] = reconv_ibuf_ctrl_valid && reconv_ibuf_ctrl.warp == warp_t'(warp);
      warp_pop[warp] = pop_valid && pop_decode[warp];
      warp_write[warp] = instr_accept && instr_decode[warp];

      head_from_next[warp] = warp_pop[warp] && next_valid_q[warp];
      head_load[warp] = head_from_next[warp] ||
          (warp_write[warp] && (!head_valid_q[warp] || warp_pop[warp]));
      next_load[warp] = warp_write[warp] && head_valid_q[warp] &&
          (next_valid_q[warp] || !warp_pop[warp]);

      entry_update[warp] = warp_flush[warp] || warp_pop[warp] || warp_write[warp];
      head_valid_d[warp] = !warp_flush[warp] &&
          (head_load[warp] || (head_valid_q[warp] && !warp_pop[warp]));
      next_valid_d[warp] = !warp_flush[warp] &&
          (next_load[warp] || (next_valid_q[warp] && !warp_pop[warp]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= '0;
      next_valid_q <= '0;
    end else begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        if (entry_update[warp]) begin
          head_valid_q[warp] <= head_valid_d[warp];
          next_valid_q[warp] <= next_valid_d[warp];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      if (head_load[warp]) begin
        head_instr_q[warp] <= head_from_next[warp] ? next_instr_q[warp] : fetch_instr.instr;
      end
      if (next_load[warp]) begin
        next_instr_q[warp] <= fetch_instr.instr;
      end
    end
  end

  // warp state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warp_state_q <= {NUM_WARPS{WARP_IDLE}};
    end else begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        if (warp_flush[warp]) begin
          warp_state_q[warp] <= reconv_ibuf_ctrl.cmd == FETCH_STOP ? WARP_STOPPED : WARP_RUNNING;
        end
      end
    end
  end

  // fetch control and credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_ctrl_valid_q <= 1'b0;
      fetch_ctrl_q       <= '0;
    end else begin
      fetch_ctrl_valid_q <= reconv_ibuf_ctrl_valid;
      if (reconv_ibuf_ctrl_valid) begin
        fetch_ctrl_q <= reconv_ibuf_ctrl;
      end
    end
  end

  // A credit is held while a branch, jump or exit of its warp is in the buffer or not yet
  // resolved, because fetch would spend it on an instruction past the control flow, which a
  // redirect then flushes. A command for the warp restores every credit, so the held ones are
  // dropped with the flush, and the others go out when the warp runs again. A barrier holds
  // nothing, since its release sends no command.
  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      head_flow[warp] = head_valid_q[warp] &&
          is_flow(head_instr_q[warp].unit, head_instr_q[warp].opcode, head_instr_q[warp].branch);
      next_flow[warp] = next_valid_q[warp] &&
          is_flow(next_instr_q[warp].unit, next_instr_q[warp].opcode, next_instr_q[warp].branch);
      flow_in_buffer[warp] = head_flow[warp] || next_flow[warp];
      flow_pop[warp] = warp_pop[warp] && head_flow[warp];
      release_request[warp] = credit_held_q[warp] != '0 && !flow_in_buffer[warp] && !flow_out_q[warp] &&
          !warp_flush[warp];
    end
  end

  // the reconvergence unit sees an issued instruction one cycle after its pop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flow_out_q   <= '0;
      flow_fresh_q <= '0;
    end else begin
      flow_fresh_q <= flow_pop;
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        if (warp_flush[warp]) begin
          flow_out_q[warp] <= 1'b0;
        end else if (flow_pop[warp]) begin
          flow_out_q[warp] <= 1'b1;
        end else if (flow_out_q[warp] && !flow_fresh_q[warp] && reconv_sched_ready[warp]) begin
          flow_out_q[warp] <= 1'b0;
        end
      end
    end
  end

  // a credit that would meet its own warp's command is dropped
  assign pop_hold   = (pop_decode & (flow_in_buffer | flow_out_q)) != '0;
  assign pop_credit = pop_valid && !pop_flushed && !pop_hold;

  gzws_rr_arbiter #(
      .NUM_REQUESTS(NUM_WARPS)
  ) u_release_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (release_request),
      .advance    (release_fire),
      .grant      (release_grant),
      .grant_valid(release_any),
      .grant_index(release_warp)
  );

  // Held credits take the port ahead of a pop, whose credit then joins its own warp's held
  // count. Otherwise steady pops would keep a ready warp with both credits held waiting for
  // a free cycle that never comes, with an empty buffer the scheduler cannot see.
  assign release_fire = release_any;
  assign pop_deferred = pop_credit && release_any;
  assign held_add = warp_pop & {NUM_WARPS{!pop_flushed && (pop_hold || pop_deferred)}};
  assign held_return = release_grant & {NUM_WARPS{release_fire}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_held_q <= '0;
    end else begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        if (warp_flush[warp]) begin
          credit_held_q[warp] <= '0;
        end else if (held_add[warp] != held_return[warp]) begin
          credit_held_q[warp] <= held_add[warp] ? credit_held_q[warp] + 1'b1 :
              credit_held_q[warp] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_credit_valid_q <= 1'b0;
      fetch_credit_warp_q  <= '0;
    end else begin
      fetch_credit_valid_q <= pop_credit || release_fire;
      if (release_fire) begin
        fetch_credit_warp_q <= release_warp;
      end else if (pop_credit) begin
        fetch_credit_warp_q <= sched_ibuf_pop_warp_s0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ibuf_csr_error_q <= '0;
    end else begin
      ibuf_csr_error_q <= instr_error;
    end
  end

  assign fetch_ctrl_valid = fetch_ctrl_valid_q;
  assign fetch_ctrl = fetch_ctrl_q;
  assign fetch_credit_valid = fetch_credit_valid_q;
  assign fetch_credit_warp = fetch_credit_warp_q;
  assign ibuf_head_valid = head_valid_q;
  assign ibuf_head_instr = head_instr_q;
  assign ibuf_csr_error = ibuf_csr_error_q;

endmodule
