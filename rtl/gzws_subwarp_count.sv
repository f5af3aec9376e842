module gzws_subwarp_count
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_REGS,
    parameter variant_e VARIANT,
    `include "gzws_types.svh"
) (
    input  mask_t  mask,
    output count_t count
);

  // rows with an active thread in variant R, the fullest lane column in variant C
  always_comb begin
    int unsigned total;
    int unsigned column;
    total = 0;
    if (VARIANT == VARIANT_R) begin
      for (int row = 0; row < ROWS; row++) begin
        if (mask[row*NUM_LANES+:NUM_LANES] != '0) begin
          total++;
        end
      end
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        column = 0;
        for (int row = 0; row < ROWS; row++) begin
          column += int'(mask[row*NUM_LANES+lane]);
        end
        if (column > total) begin
          total = column;
        end
      end
    end
    count = count_t'(total);
  end

endmodule
