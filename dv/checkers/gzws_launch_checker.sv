module gzws_launch_checker
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_REGS,
    `include "gzws_types.svh"
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         launch_valid,
    input logic                                         launch_ready,
    input launch_beat_t                                 launch_beat,
    input logic                                         launch_writeback_valid,
    input launch_write_t                                launch_writeback_write,
    input logic                                         writeback_launch_ready,
    input logic                                         launch_warp_start_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input warp_start_t                                  launch_warp_start,
    input logic                                         done_valid,
    input done_t                                        done,
    /* verilator lint_on UNUSEDSIGNAL */
    input errors_t                                      launch_csr_error,
    input logic          [NUM_WARPS-1:0]                slot_reserved_q,
    input logic          [NUM_WARPS-1:0]                slot_taken_q,
    input logic                                         partial_valid_q,
    input warp_t                                        partial_group_q,
    input logic          [NUM_WARPS-1:0]                group_in_use_q,
    input logic          [NUM_WARPS-1:0][WG_SIZE_W-1:0] group_size_q,
    input logic          [NUM_WARPS-1:0][WG_SIZE_W-1:0] group_launched_q,
    input logic          [NUM_WARPS-1:0][WG_SIZE_W-1:0] group_completed_q,
    input logic                                         decide_fits
);

  // shadow of started warps
  logic  [NUM_WARPS-1:0] live_q;
  warp_t [NUM_WARPS-1:0] live_group_q;
  logic  [NUM_WARPS-1:0] done_slot;
  logic  [NUM_WARPS-1:0] start_slot;

  assign done_slot  = done_valid ? NUM_WARPS'(1) << done.warp : '0;
  assign start_slot = launch_warp_start_valid ? NUM_WARPS'(1) << launch_warp_start.warp : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q       <= '0;
      live_group_q <= '0;
    end else begin
      live_q <= (live_q & ~done_slot) | start_slot;
      if (launch_warp_start_valid) begin
        live_group_q[launch_warp_start.warp] <= launch_warp_start.workgroup;
      end
    end
  end

  // table invariants
  int   reserved_expected;
  int   unclaimed_expected;
  logic group_counts_bad;

  always_comb begin
    reserved_expected  = 0;
    unclaimed_expected = 0;
    group_counts_bad   = 1'b0;
    for (int group = 0; group < NUM_WARPS; group++) begin
      if (group_in_use_q[group]) begin
        reserved_expected = reserved_expected + int'(group_size_q[group]) -
            int'(group_completed_q[group]);
        if (group_launched_q[group] > group_size_q[group] ||
            group_completed_q[group] > group_launched_q[group] ||
            group_completed_q[group] >= group_size_q[group] ||
            group_size_q[group] == '0) begin
          group_counts_bad = 1'b1;
        end
      end
    end
    if (partial_valid_q) begin
      unclaimed_expected = int'(group_size_q[partial_group_q]) -
          int'(group_launched_q[partial_group_q]);
    end
  end

  // port handshakes
  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    launch_valid && !launch_ready |=> launch_valid && $stable(
      launch_beat
  ));

  a_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) launch_ready |=> !launch_ready);

  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    launch_writeback_valid && !writeback_launch_ready |=>
      launch_writeback_valid && $stable(
      launch_writeback_write
  ));

  a_write_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    writeback_launch_ready |-> launch_writeback_valid);

  a_error_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(launch_csr_error));

  // slot bitmaps
  a_taken_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_taken_q & ~slot_reserved_q) == '0);

  a_reserved_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      slot_reserved_q
  ) == reserved_expected);

  a_unclaimed_partial :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      slot_reserved_q & ~slot_taken_q
  ) == unclaimed_expected);

  a_partial_in_use :
  assert property (@(posedge clk) disable iff (!rst_n)
    partial_valid_q |-> group_in_use_q[partial_group_q]);

  a_group_counts :
  assert property (@(posedge clk) disable iff (!rst_n) !group_counts_bad);

  a_live_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (live_q & ~slot_taken_q) == '0);

  // starts and completions
  a_start_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    launch_warp_start_valid |-> slot_taken_q[launch_warp_start.warp]);

  a_start_not_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    launch_warp_start_valid |-> !live_q[launch_warp_start.warp]);

  a_start_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
    launch_warp_start_valid |-> launch_warp_start.mask != '0 &&
      (launch_warp_start.mask & (launch_warp_start.mask + 1'b1)) == '0);

  a_start_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    launch_warp_start_valid |-> !launch_writeback_valid);

  a_done_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid |-> live_q[done.warp] && live_group_q[done.warp] == done.workgroup);

  // test plan cover points
  c_header_interleaved :
  cover property (@(posedge clk) disable iff (!rst_n) launch_csr_error[ERR_LAUNCH_INTERLEAVED]);

  c_header_waits_for_slots :
  cover property (@(posedge clk) disable iff (!rst_n) launch_valid && !decide_fits);

endmodule

bind gzws_launch gzws_launch_checker #(
    .NUM_WARPS (NUM_WARPS),
    .WARP_WIDTH(WARP_WIDTH),
    .NUM_LANES (NUM_LANES),
    .NUM_REGS  (NUM_REGS)
) u_launch_checker (.*);
