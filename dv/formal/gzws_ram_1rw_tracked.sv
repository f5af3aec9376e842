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

  // only the word at tracked_address is stored, and every other read returns any value. The
  // script leaves the undriven fresh_address and fresh free, tracked_address keeps the value
  // taken in the first cycle, and the harness pins it.
  logic              loaded_q = 1'b0;
  logic [ADDR_W-1:0] tracked_address;
  logic [ADDR_W-1:0] fresh_address;
  logic [ WIDTH-1:0] tracked_word;
  logic [ WIDTH-1:0] fresh;

  always_ff @(posedge clk) begin
    loaded_q <= 1'b1;
    if (!loaded_q) begin
      tracked_address <= fresh_address;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && write && address == tracked_address) begin
      tracked_word <= write_data;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && !write) begin
      read_data <= (address == tracked_address) ? tracked_word : fresh;
    end
  end

endmodule
