module gzws_regfile
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_BANKS,
    parameter int NUM_REGS,
    parameter variant_e VARIANT,
    `include "gzws_bank_sizes.svh"
    localparam int NUM_SLICES = (VARIANT == VARIANT_C) ? NUM_LANES : 1
) (
    input logic clk,

    // writes
    input logic  [NUM_LANES-1:0][NUM_BANKS-1:0]                  writeback_operand_write_valid,
    input logic  [NUM_LANES-1:0][NUM_BANKS-1:0][BANK_ADDR_W-1:0] writeback_operand_write_address,
    input data_t [NUM_LANES-1:0][NUM_BANKS-1:0]                  writeback_operand_write_data,

    // reads, data is valid in the cycle after the enable
    input  logic  [ NUM_LANES-1:0][NUM_BANKS-1:0]                  arbiter_regfile_read_enable,
    input  logic  [NUM_SLICES-1:0][NUM_BANKS-1:0][BANK_ADDR_W-1:0] arbiter_regfile_read_address,
    output data_t [ NUM_LANES-1:0][NUM_BANKS-1:0]                  regfile_collector_data
);

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    localparam int Slice = (VARIANT == VARIANT_C) ? lane : 0;

    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      logic                   enable;
      logic [BANK_ADDR_W-1:0] address;

      // a write never meets a read here, the arbiter grants no read on a written lane
      assign enable = writeback_operand_write_valid[lane][bank] ||
          arbiter_regfile_read_enable[lane][bank];
      assign address = writeback_operand_write_valid[lane][bank] ?
          writeback_operand_write_address[lane][bank] :
          arbiter_regfile_read_address[Slice][bank];

      gzws_ram_1rw #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(DATA_W)
      ) u_bank (
          .clk       (clk),
          .enable    (enable),
          .write     (writeback_operand_write_valid[lane][bank]),
          .address   (address),
          .write_data(writeback_operand_write_data[lane][bank]),
          .read_data (regfile_collector_data[lane][bank])
      );
    end
  end

endmodule
