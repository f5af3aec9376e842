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

  // nothing is stored: the script makes the undriven bit free in every cycle, so a read
  // returns any value in its lowest bit, which is enough to tell one bank's word from another's
  logic fresh;

  always_ff @(posedge clk) begin
    if (enable && !write) begin
      read_data <= WIDTH'(fresh);
    end
  end

endmodule
