module gzws_top_load_checker
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_REGS,
    `include "gzws_types.svh"
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic       [NUM_EXEC_UNITS-1:0] writeback_valid,
    input logic       [NUM_EXEC_UNITS-1:0] writeback_ready,
    // only the write flags are counted
    /* verilator lint_off UNUSEDSIGNAL */
    input writeback_t [NUM_EXEC_UNITS-1:0] writeback_record
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic   writing;
  longint cycle;
  longint first_write;
  longint last_write;
  longint write_cycles;

  always_comb begin
    writing = 1'b0;
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      writing |= writeback_valid[unit] && writeback_ready[unit] && writeback_record[unit].write;
    end
  end

  initial begin
    cycle = 0;
    first_write = -1;
    last_write = -1;
    write_cycles = 0;
    gzws_run_end_pkg::parties++;
  end

  // cycles that take a writing record, over the span from the first to the last
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && writing) begin
      if (first_write < 0) first_write <= cycle;
      last_write   <= cycle;
      write_cycles <= write_cycles + 1;
    end
  end

  final begin
    if (write_cycles > 0) begin
      $display("writeback load: %0d of %0d cycles take a writing record (%0.2f)", write_cycles,
               last_write - first_write + 1,
               real'(write_cycles) / real'(last_write - first_write + 1));
    end
    gzws_run_end_pkg::close();
  end

endmodule

bind gzws_top gzws_top_load_checker #(
    .NUM_WARPS (NUM_WARPS),
    .WARP_WIDTH(WARP_WIDTH),
    .NUM_LANES (NUM_LANES),
    .NUM_REGS  (NUM_REGS)
) u_top_load_checker (.*);
