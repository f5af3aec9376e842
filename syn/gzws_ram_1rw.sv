module gzws_ram_1rw #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] address,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

  // macro geometry, fakeram7_256x32
  localparam int MACRO_DEPTH = 256;
  localparam int MACRO_WIDTH = 32;
  localparam int MACRO_ADDR_W = 8;
  // low enough that the 32 x 96 stack RAM of the layout build maps to macros as well
  localparam int FLOP_BITS_MAX = 2048;
  localparam int SLICES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int SLICE_W = (SLICES > 1) ? $clog2(SLICES) : 1;
  localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

  if (DEPTH * WIDTH > FLOP_BITS_MAX) begin : g_macros
    logic [MACRO_ADDR_W-1:0] macro_address;
    logic [SLICE_W-1:0] slice;
    logic [SLICE_W-1:0] read_slice_q;
    logic [PADDED_W-1:0] padded_write_data;
    logic [SLICES-1:0][PADDED_W-1:0] slice_read_data;

    // address split, low bits inside a macro and high bits select the slice
    if (SLICES > 1) begin : g_deep
      assign macro_address = address[MACRO_ADDR_W-1:0];
      assign slice = address[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_shallow
      assign macro_address = MACRO_ADDR_W'(address);
      assign slice = '0;
    end

    assign padded_write_data = PADDED_W'(write_data);

    for (genvar row = 0; row < SLICES; row++) begin : g_slice
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (enable && slice == SLICE_W'(row)),
            .we_in  (write),
            .addr_in(macro_address),
            .wd_in  (padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (slice_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // output select follows the slice of the last read
    always_ff @(posedge clk) begin
      if (enable && !write) begin
        read_slice_q <= slice;
      end
    end

    assign read_data = slice_read_data[read_slice_q][WIDTH-1:0];
  end else begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (enable && write) begin
        memory[address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (enable && !write) begin
        read_data <= memory[address];
      end
    end
  end

endmodule
