module gzws_collector_checker
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_REGS,
    parameter variant_e VARIANT,
    localparam int NUM_SLICES = (VARIANT == VARIANT_C) ? NUM_LANES : 1,
    `include "gzws_types.svh"
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        busy_q,
    input logic                                        arbiter_collector_alloc,
    input logic                                        dispatch_collector_take,
    input logic                                        collector_dispatch_complete,
    // the checker looks at the source and lane valid bits only
    /* verilator lint_off UNUSEDSIGNAL */
    input subwarp_t                                    subwarp_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [ NUM_SLICES-1:0][NUM_SOURCES-1:0] pending_q,
    input logic     [ NUM_SLICES-1:0][NUM_SOURCES-1:0] granted_q,
    input lanes_t   [NUM_SOURCES-1:0]                  arrived_q,
    input lanes_t   [NUM_SOURCES-1:0]                  capture
);

  // assertions are disabled by the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */

  lanes_t [NUM_SOURCES-1:0] capture_outside;
  lanes_t [NUM_SOURCES-1:0] needed;
  lanes_t [NUM_SOURCES-1:0] missing;

  always_comb begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      capture_outside[source] = capture[source] & (arrived_q[source] |
          ~subwarp_q.lane_valid | {NUM_LANES{!subwarp_q.src_valid[source] || !busy_q}});
      needed[source] = subwarp_q.lane_valid & {NUM_LANES{subwarp_q.src_valid[source]}};
      missing[source] = needed[source] & ~arrived_q[source] & ~capture[source];
    end
  end

  a_capture_pending_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) capture_outside == '0);

  a_reads_only_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy_q |-> pending_q == '0 && granted_q == '0);

  a_pending_not_arrived :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q && pending_q != '0 |-> !(&arrived_q));

  a_take_only_busy :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_collector_take |-> busy_q);

  a_alloc_not_while_reading :
  assert property (@(posedge clk) disable iff (!rst_n)
      arbiter_collector_alloc && !dispatch_collector_take |-> pending_q == '0 && granted_q == '0);

  a_refill_after_last_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      arbiter_collector_alloc && dispatch_collector_take |-> pending_q == '0);

  // forwarded completion
  a_complete_all_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      collector_dispatch_complete |-> busy_q && missing == '0);

  a_incomplete_lane_missing :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_q && !collector_dispatch_complete |-> missing != '0);

  // a word returning for the sub-warp taken sets no arrived bit of the new one
  a_refill_arrived_from_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      arbiter_collector_alloc |=> arrived_q == ~needed);

  // test plan cover points
  c_refill_on_last_return :
  cover property (@(posedge clk) disable iff (!rst_n)
      arbiter_collector_alloc && dispatch_collector_take && capture != '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gzws_collector gzws_collector_checker #(
    .NUM_WARPS (NUM_WARPS),
    .WARP_WIDTH(WARP_WIDTH),
    .NUM_LANES (NUM_LANES),
    .NUM_REGS  (NUM_REGS),
    .VARIANT   (VARIANT)
) u_collector_checker (.*);
