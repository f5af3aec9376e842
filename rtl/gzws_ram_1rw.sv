module gzws_ram_1rw #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] address,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

  // behavioral model, replaced by a macro wrapper in synthesis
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

endmodule
