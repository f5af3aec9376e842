module gzws_reconv_merge
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_REGS,
    `include "gzws_types.svh"
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           writeback_reconv_branch_valid,
    input  branch_record_t writeback_reconv_branch,
    output logic           merge_valid,
    output warp_t          merge_warp,
    output mask_t          merge_taken
);

  logic  valid_q;
  warp_t warp_q;
  mask_t taken_q;
  mask_t record_taken;

  // taken bits scattered to thread positions
  always_comb begin
    record_taken = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int row = 0; row < ROWS; row++) begin
        if (writeback_reconv_branch.lane_valid[lane] &&
            writeback_reconv_branch.lane_row[lane] == row_t'(row)) begin
          record_taken[row*NUM_LANES+lane] = writeback_reconv_branch.taken[lane];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= writeback_reconv_branch_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (writeback_reconv_branch_valid) begin
      warp_q  <= writeback_reconv_branch.warp;
      taken_q <= record_taken;
    end
  end

  assign merge_valid = valid_q;
  assign merge_warp  = warp_q;
  assign merge_taken = taken_q;

endmodule
