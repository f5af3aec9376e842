// The probe charges every cycle without a sub-warp written into a collector to one cause. A
// cycle in which the former offers nothing is charged to the scheduler four cycles earlier,
// when no unit instruction was picked (pick, issue, queue, working register, output
// register), and a cycle in which the former offers a sub-warp that no collector takes is
// charged to the oldest collector, by the read that kept it from completing.
/* verilator lint_off SYNCASYNCNET */
module gzws_top_issue_loss_checker
  import gzws_pkg::*;
#(
    parameter  int       NUM_WARPS,
    parameter  int       WARP_WIDTH,
    parameter  int       NUM_LANES,
    parameter  int       NUM_REGS,
    parameter  int       NUM_BANKS,
    parameter  int       NUM_COLLECTORS,
    parameter  variant_e VARIANT,
    localparam int       NUM_SLICES     = (VARIANT == VARIANT_C) ? NUM_LANES : 1,
    localparam int       OLD_CANDIDATES = NUM_COLLECTORS * NUM_SOURCES,
    localparam int       NUM_CANDIDATES = OLD_CANDIDATES + NUM_SOURCES,
    `include "gzws_types.svh"
) (
    input logic clk,
    input logic rst_n,

    // scheduler
    input logic   [NUM_WARPS-1:0] ibuf_head_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input instr_t [NUM_WARPS-1:0] ibuf_head_instr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   [NUM_WARPS-1:0] reconv_sched_ready,
    input logic   [NUM_WARPS-1:0] reconv_warp_live,
    input logic   [NUM_WARPS-1:0] scoreboard_sched_pass,
    input logic                   sched_ibuf_pop_valid_s0,
    input warp_t                  sched_ibuf_pop_warp_s0,
    input logic   [NUM_WARPS-1:0] sched_eligible,
    input logic   [NUM_WARPS-1:0] sched_credit_ok,
    input logic   [NUM_WARPS-1:0] sched_resource_ok,
    input logic                   sched_queue_blocked,

    // fetch
    input logic                 fetch_instr_valid,
    input logic                 ibuf_instr_accept,
    input logic [NUM_WARPS-1:0] ibuf_warp_flush,
    input logic [NUM_WARPS-1:0] ibuf_head_valid_q,
    input logic [NUM_WARPS-1:0] ibuf_next_valid_q,

    // former and collectors
    input logic                                          former_operand_alloc_valid_c0,
    input logic                                          operand_former_ready_c0,
    input logic [NUM_COLLECTORS-1:0]                     arbiter_collector_alloc,
    input logic [NUM_COLLECTORS-1:0]                     operand_dispatch_busy,
    input logic [NUM_COLLECTORS-1:0]                     operand_dispatch_complete,
    input logic [NUM_COLLECTORS-1:0][NUM_COLLECTORS-1:0] operand_dispatch_older,
    input logic [NUM_COLLECTORS-1:0]                     dispatch_operand_take,

    // bank arbitration
    input logic [NUM_SLICES-1:0][NUM_BANKS-1:0][NUM_CANDIDATES-1:0] arbiter_request,
    input logic [NUM_SLICES-1:0][NUM_BANKS-1:0][NUM_CANDIDATES-1:0] arbiter_request_urgent,
    input logic [NUM_SLICES-1:0][NUM_BANKS-1:0][NUM_CANDIDATES-1:0] arbiter_oldest_read,
    input logic [NUM_SLICES-1:0][NUM_BANKS-1:0][NUM_CANDIDATES-1:0] arbiter_grant
);

  typedef enum int {
    CAUSE_REQUEST,
    CAUSE_CONTROL,
    CAUSE_QUEUE_FULL,
    CAUSE_CREDITS,
    CAUSE_RESERVATION,
    CAUSE_TWO_CYCLE,
    CAUSE_SCOREBOARD,
    CAUSE_BUFFER,
    CAUSE_RECONV,
    CAUSE_NO_WARP,
    CAUSE_DISPATCH,
    CAUSE_WRITE,
    CAUSE_URGENT,
    CAUSE_READ,
    CAUSE_UNEXPLAINED,
    NUM_CAUSES
  } cause_e;

  localparam int PICK_TO_OFFER = 4;
  localparam int FEW_WARPS = 8;

  cause_e                                      warp_cause             [     NUM_WARPS];
  cause_e                                      warp_cause_q           [     NUM_WARPS];
  cause_e                                      pick_cause;
  cause_e                                      pick_cause_q           [ PICK_TO_OFFER];
  logic   [     NUM_WARPS-1:0]                 picked_q;
  logic   [     NUM_WARPS-1:0]                 picked_qq;
  logic   [     NUM_WARPS-1:0]                 pick_onehot;

  cause_e                                      denial                 [NUM_COLLECTORS];
  cause_e                                      denial_q               [NUM_COLLECTORS];
  logic   [NUM_COLLECTORS-1:0][NUM_SLICES-1:0] denied_slices;
  logic   [NUM_COLLECTORS-1:0][NUM_SLICES-1:0] denied_slices_q;
  logic   [NUM_COLLECTORS-1:0]                 oldest_busy;

  logic                                        offer;
  logic                                        written;
  int                                          live_warps;
  logic                                        started;
  longint                                      cycle;
  longint                                      first_write;
  longint                                      last_write;
  longint                                      writes;
  longint                                      lost                   [    NUM_CAUSES];
  longint                                      lost_at_cycle          [             $];
  cause_e                                      cause_at_cycle         [             $];
  bit                                          few_at_cycle           [             $];
  longint                                      held                   [    NUM_CAUSES];
  longint                                      held_one_lane;
  longint                                      lane_kept              [    NUM_SLICES];
  longint                                      offer_refused_one_lane;
  longint                                      idle_picks;
  longint                                      full_cycles;
  longint                                      picks;
  longint                                      fetch_presented;
  longint                                      fetch_accepted;
  longint                                      fetch_flushed;
  longint                                      full_writes;
  longint                                      first_full;
  longint                                      last_full;
  longint                                      idle_warps             [    NUM_CAUSES];

  function automatic string cause_name(cause_e cause);
    case (cause)
      CAUSE_CONTROL:     return "control instruction picked";
      CAUSE_QUEUE_FULL:  return "former queue full";
      CAUSE_CREDITS:     return "unit credits";
      CAUSE_RESERVATION: return "unit reserved for another warp";
      CAUSE_TWO_CYCLE:   return "two-cycle rule";
      CAUSE_SCOREBOARD:  return "scoreboard";
      CAUSE_BUFFER:      return "instruction buffer empty";
      CAUSE_RECONV:      return "branch, pop, redirect or barrier pending";
      CAUSE_NO_WARP:     return "no live warp";
      CAUSE_DISPATCH:    return "collector complete, dispatch queue full";
      CAUSE_WRITE:       return "collector read lost to a write";
      CAUSE_URGENT:      return "collector read lost to an urgent read";
      CAUSE_READ:        return "collector read lost to an older read";
      default:           return "unexplained";
    endcase
  endfunction

  function automatic string cause_key(cause_e cause);
    case (cause)
      CAUSE_CONTROL:     return "control";
      CAUSE_QUEUE_FULL:  return "queue_full";
      CAUSE_CREDITS:     return "credits";
      CAUSE_RESERVATION: return "reservation";
      CAUSE_TWO_CYCLE:   return "two_cycle";
      CAUSE_SCOREBOARD:  return "scoreboard";
      CAUSE_BUFFER:      return "buffer_empty";
      CAUSE_RECONV:      return "reconvergence";
      CAUSE_NO_WARP:     return "no_warp";
      CAUSE_DISPATCH:    return "dispatch_full";
      CAUSE_WRITE:       return "read_write";
      CAUSE_URGENT:      return "read_urgent";
      CAUSE_READ:        return "read_conflict";
      default:           return "unexplained";
    endcase
  endfunction

  // scheduler cause per warp, a warp whose conditions hold but whose registered eligibility
  // has not caught up keeps the cause of the previous cycle
  always_comb begin
    pick_onehot = '0;
    if (sched_ibuf_pop_valid_s0) pick_onehot[sched_ibuf_pop_warp_s0] = 1'b1;
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      if (!reconv_warp_live[warp]) warp_cause[warp] = CAUSE_NO_WARP;
      else if (!reconv_sched_ready[warp]) warp_cause[warp] = CAUSE_RECONV;
      else if (!ibuf_head_valid[warp]) warp_cause[warp] = CAUSE_BUFFER;
      else if (!scoreboard_sched_pass[warp]) warp_cause[warp] = CAUSE_SCOREBOARD;
      else if (picked_q[warp] || picked_qq[warp]) warp_cause[warp] = CAUSE_TWO_CYCLE;
      else if (!sched_eligible[warp]) warp_cause[warp] = warp_cause_q[warp];
      else if (!sched_resource_ok[warp])
        warp_cause[warp] = sched_credit_ok[warp] ? CAUSE_RESERVATION : CAUSE_CREDITS;
      else warp_cause[warp] = CAUSE_REQUEST;
    end
  end

  // the cause of an idle pick is the warp nearest to a pick
  always_comb begin
    if (sched_ibuf_pop_valid_s0) begin
      pick_cause = is_exec_unit(ibuf_head_instr[sched_ibuf_pop_warp_s0].unit) ? CAUSE_REQUEST :
          CAUSE_CONTROL;
    end else if (sched_queue_blocked) begin
      pick_cause = CAUSE_QUEUE_FULL;
    end else begin
      pick_cause = CAUSE_NO_WARP;
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        if (warp_cause[warp] == CAUSE_REQUEST) pick_cause = CAUSE_UNEXPLAINED;
        else if (pick_cause != CAUSE_UNEXPLAINED && warp_cause[warp] < pick_cause)
          pick_cause = warp_cause[warp];
      end
    end
  end

  // why each collector's reads were refused in this cycle
  always_comb begin
    for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
      logic any_write;
      logic any_urgent;
      logic any_read;
      any_write = 1'b0;
      any_urgent = 1'b0;
      any_read = 1'b0;
      denied_slices[collector] = '0;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          for (int source = 0; source < NUM_SOURCES; source++) begin
            int candidate;
            candidate = arbiter_collector_alloc[collector] ? OLD_CANDIDATES + source :
                collector * NUM_SOURCES + source;
            if (arbiter_request[slice][bank][candidate] &&
                !arbiter_grant[slice][bank][candidate]) begin
              denied_slices[collector][slice] = 1'b1;
              if (arbiter_request_urgent[slice][bank] != '0) any_urgent = 1'b1;
              else if (arbiter_oldest_read[slice][bank][candidate]) any_write = 1'b1;
              else any_read = 1'b1;
            end
          end
        end
      end
      if (any_write) denial[collector] = CAUSE_WRITE;
      else if (any_urgent) denial[collector] = CAUSE_URGENT;
      else if (any_read) denial[collector] = CAUSE_READ;
      else denial[collector] = CAUSE_UNEXPLAINED;
    end
  end

  always_comb begin
    for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
      oldest_busy[collector] = operand_dispatch_busy[collector];
      for (int other = 0; other < NUM_COLLECTORS; other++) begin
        if (other != collector && operand_dispatch_busy[other] &&
            operand_dispatch_older[other][collector]) begin
          oldest_busy[collector] = 1'b0;
        end
      end
    end
  end

  assign offer   = former_operand_alloc_valid_c0;
  assign written = former_operand_alloc_valid_c0 && operand_former_ready_c0;
  always_comb begin
    live_warps = 0;
    for (int warp = 0; warp < NUM_WARPS; warp++) live_warps += int'(reconv_warp_live[warp]);
  end

  initial begin
    started = 1'b0;
    cycle = 0;
    first_write = -1;
    last_write = -1;
    writes = 0;
    foreach (lost[cause]) lost[cause] = 0;
    foreach (held[cause]) held[cause] = 0;
    foreach (lane_kept[slice]) lane_kept[slice] = 0;
    held_one_lane = 0;
    offer_refused_one_lane = 0;
    idle_picks = 0;
    full_cycles = 0;
    picks = 0;
    fetch_presented = 0;
    fetch_accepted = 0;
    fetch_flushed = 0;
    full_writes = 0;
    first_full = -1;
    last_full = -1;
    foreach (idle_warps[cause]) idle_warps[cause] = 0;
    gzws_run_end_pkg::parties++;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picked_q  <= '0;
      picked_qq <= '0;
      started   <= 1'b0;
      foreach (warp_cause_q[warp]) warp_cause_q[warp] <= CAUSE_NO_WARP;
      foreach (pick_cause_q[stage]) pick_cause_q[stage] <= CAUSE_NO_WARP;
      foreach (denial_q[collector]) denial_q[collector] <= CAUSE_UNEXPLAINED;
      denied_slices_q <= '0;
    end else begin
      picked_q  <= pick_onehot;
      picked_qq <= picked_q;
      started   <= 1'b1;
      foreach (warp_cause_q[warp]) warp_cause_q[warp] <= warp_cause[warp];
      pick_cause_q[0] <= pick_cause;
      for (int stage = 1; stage < PICK_TO_OFFER; stage++) begin
        pick_cause_q[stage] <= pick_cause_q[stage-1];
      end
      foreach (denial_q[collector]) denial_q[collector] <= denial[collector];
      denied_slices_q <= denied_slices;
    end
  end

  // every cycle from the first sub-warp on is recorded, and the lost cycles after the last
  // one are dropped at the end of the test
  always @(posedge clk) begin
    cycle++;
    if (rst_n && started) begin
      cause_e cause;
      if (written) begin
        if (first_write < 0) first_write = cycle;
        last_write = cycle;
        writes++;
      end else if (first_write >= 0) begin
        if (!offer) begin
          cause = pick_cause_q[PICK_TO_OFFER-1];
          if (cause == CAUSE_REQUEST) cause = CAUSE_UNEXPLAINED;
        end else if ((operand_dispatch_busy & operand_dispatch_complete & ~dispatch_operand_take)
                     != '0) begin
          cause = CAUSE_DISPATCH;
        end else begin
          cause = CAUSE_UNEXPLAINED;
          for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
            if (oldest_busy[collector] && !operand_dispatch_complete[collector]) begin
              cause = denial_q[collector];
              if ($countones(denied_slices_q[collector]) == 1) begin
                offer_refused_one_lane++;
                for (int slice = 0; slice < NUM_SLICES; slice++) begin
                  if (denied_slices_q[collector][slice]) lane_kept[slice]++;
                end
              end
            end
          end
        end
        lost_at_cycle.push_back(cycle);
        cause_at_cycle.push_back(cause);
        few_at_cycle.push_back(live_warps < FEW_WARPS);
      end

      // cycles with enough live warps, which the launch ramp and the tail leave out
      if (first_write >= 0 && live_warps >= FEW_WARPS) begin
        full_cycles++;
        if (written) full_writes++;
        if (first_full < 0) first_full = cycle;
        last_full = cycle;
      end

      // fetch port use, and instructions fetched only to be flushed
      if (first_write >= 0) begin
        picks += longint'(sched_ibuf_pop_valid_s0);
        fetch_presented += longint'(fetch_instr_valid);
        fetch_accepted += longint'(ibuf_instr_accept);
        fetch_flushed += $countones(
            ibuf_warp_flush & ibuf_head_valid_q
        ) + $countones(
            ibuf_warp_flush & ibuf_next_valid_q
        );
      end

      // states of the live warps in a cycle without a pick
      if (first_write >= 0 && !sched_ibuf_pop_valid_s0 && !sched_queue_blocked) begin
        idle_picks++;
        foreach (warp_cause[warp]) idle_warps[warp_cause[warp]]++;
      end

      // every cycle a collector is held by a refused read
      if (first_write >= 0) begin
        for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
          if (operand_dispatch_busy[collector] && !operand_dispatch_complete[collector] &&
              !arbiter_collector_alloc[collector]) begin
            held[denial_q[collector]]++;
            if ($countones(denied_slices_q[collector]) == 1) held_one_lane++;
          end else if (operand_dispatch_busy[collector] && operand_dispatch_complete[collector] &&
                       !dispatch_operand_take[collector]) begin
            held[CAUSE_DISPATCH]++;
          end
        end
      end
    end
  end

  final begin
    longint window;
    longint total_lost;
    longint few;
    longint held_total;
    if (writes > 0 && gzws_collect_latency_pkg::kernel_knob("target_issue_rate") >= 0) begin
      window = last_write - first_write + 1;
      total_lost = 0;
      few = 0;
      foreach (lost_at_cycle[index]) begin
        if (lost_at_cycle[index] < last_write) begin
          lost[cause_at_cycle[index]]++;
          total_lost++;
          if (few_at_cycle[index]) few++;
        end
      end
      $display(
          "issue loss: %0d cycles from the first to the last sub-warp into a collector, %0d sub-warps, %0d cycles without one (%0d of them with fewer than %0d live warps)",
          window, writes, total_lost, few, FEW_WARPS);
      $display("FIGURE issue_loss_rate=%0.3f lost=%0d window=%0d", real'(writes) / real'(window),
               total_lost, window);
      for (int cause = int'(CAUSE_CONTROL); cause < int'(NUM_CAUSES); cause++) begin
        if (lost[cause] != 0 || cause != int'(CAUSE_UNEXPLAINED)) begin
          $display("FIGURE issue_loss_%0s=%0d share=%0.3f (%0s)", cause_key(cause_e'(cause)),
                   lost[cause], real'(lost[cause]) / real'(window), cause_name(cause_e'(cause)));
        end
      end
      if (full_cycles > 0) begin
        $display(
            "FIGURE issue_loss_rate_live=%0.3f (%0d sub-warps in %0d cycles with %0d or more live warps, first at %0d and last at %0d cycles into the window)",
            real'(full_writes) / real'(full_cycles), full_writes, full_cycles, FEW_WARPS,
            first_full - first_write, last_full - first_write);
      end
      $display(
          "issue loss: from the first sub-warp to the end, %0d picks, %0d instructions presented by fetch, %0d taken into the buffer, %0d flushed from it",
          picks, fetch_presented, fetch_accepted, fetch_flushed);
      if (idle_picks > 0) begin
        string states;
        states = "";
        for (int cause = int'(CAUSE_CREDITS); cause <= int'(CAUSE_NO_WARP); cause++) begin
          states = {
            states,
            $sformatf(
                ", %0s %0.2f",
                cause_key(
                    cause_e'(cause)
                ),
                real'(idle_warps[cause]) / real'(idle_picks)
            )
          };
        end
        $display(
            "issue loss: %0d cycles without a pick or a full queue, warps per cycle by state%0s",
            idle_picks, states);
      end
      held_total = 0;
      foreach (held[cause]) held_total += held[cause];
      $display(
          "collectors held past completion time: %0d collector-cycles, %0d by refused reads on one lane only",
          held_total, held_one_lane);
      for (int cause = int'(CAUSE_DISPATCH); cause < int'(NUM_CAUSES); cause++) begin
        if (held[cause] != 0) begin
          $display("FIGURE collector_held_%0s=%0d (%0s)", cause_key(cause_e'(cause)), held[cause],
                   cause_name(cause_e'(cause)));
        end
      end
      if (NUM_SLICES > 1) begin
        string lanes;
        lanes = "";
        foreach (lane_kept[slice]) lanes = {lanes, $sformatf(" %0d", lane_kept[slice])};
        $display(
            "issue loss: %0d refused offers with the oldest collector held by one lane, per lane:%0s",
            offer_refused_one_lane, lanes);
      end
    end
    gzws_run_end_pkg::close();
  end

endmodule
/* verilator lint_on SYNCASYNCNET */

bind gzws_top gzws_top_issue_loss_checker #(
    .NUM_WARPS     (NUM_WARPS),
    .WARP_WIDTH    (WARP_WIDTH),
    .NUM_LANES     (NUM_LANES),
    .NUM_REGS      (NUM_REGS),
    .NUM_BANKS     (NUM_BANKS),
    .NUM_COLLECTORS(NUM_COLLECTORS),
    .VARIANT       (VARIANT)
) u_top_issue_loss_checker (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .ibuf_head_valid              (ibuf_head_valid),
    .ibuf_head_instr              (ibuf_head_instr),
    .reconv_sched_ready           (reconv_sched_ready),
    .reconv_warp_live             (reconv_warp_live),
    .scoreboard_sched_pass        (scoreboard_sched_pass),
    .sched_ibuf_pop_valid_s0      (sched_ibuf_pop_valid_s0),
    .sched_ibuf_pop_warp_s0       (sched_ibuf_pop_warp_s0),
    .sched_eligible               (u_scheduler.eligible_q),
    .sched_credit_ok              (u_scheduler.credit_ok),
    .sched_resource_ok            (u_scheduler.resource_ok),
    .sched_queue_blocked          (u_scheduler.queue_blocked),
    .fetch_instr_valid            (fetch_instr_valid),
    .ibuf_instr_accept            (u_ibuf.instr_accept),
    .ibuf_warp_flush              (u_ibuf.warp_flush),
    .ibuf_head_valid_q            (u_ibuf.head_valid_q),
    .ibuf_next_valid_q            (u_ibuf.next_valid_q),
    .former_operand_alloc_valid_c0(former_operand_alloc_valid_c0),
    .operand_former_ready_c0      (operand_former_ready_c0),
    .arbiter_collector_alloc      (u_operand.arbiter_collector_alloc),
    .operand_dispatch_busy        (operand_dispatch_busy),
    .operand_dispatch_complete    (operand_dispatch_complete),
    .operand_dispatch_older       (operand_dispatch_older),
    .dispatch_operand_take        (dispatch_operand_take),
    .arbiter_request              (u_operand.u_bank_arbiter.request),
    .arbiter_request_urgent       (u_operand.u_bank_arbiter.request_urgent),
    .arbiter_oldest_read          (u_operand.u_bank_arbiter.oldest_read),
    .arbiter_grant                (u_operand.u_bank_arbiter.grant)
);
