module gzws_lsu_data
  import gzws_pkg::*;
  import gzws_lsu_pkg::*;
#(
    parameter int NUM_WARPS = BUILD_R.num_warps,
    parameter int WARP_WIDTH = BUILD_R.warp_width,
    parameter int NUM_LANES = BUILD_R.num_lanes,
    parameter int NUM_REGS = BUILD_R.num_regs,
    parameter int L1_SETS = 64,
    parameter int L1_WAYS = 4,
    parameter int NUM_MSHRS = 32,
    parameter int MSHR_TARGETS = 8,
    parameter int NUM_SLOTS = 64,
    `include "gzws_types.svh",
    `include "gzws_lsu_types.svh"
) (
    input logic clk,
    input logic rst_n,

    // requests of D
    input logic          tags_data_valid_d,
    input data_request_t tags_data_request_d,
    input logic          fill_data_valid_d,
    input data_request_t fill_data_request_d,

    // served line, in S
    output logic   data_gather_serve_valid_s,
    output serve_t data_gather_serve_s
);

  localparam int DEPTH = L1_SETS * L1_WAYS;
  localparam int ADDRESS_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                          request_valid;
  data_request_t                 request;
  logic                          request_serve;
  logic          [ADDRESS_W-1:0] address;
  lanes_t                        column_enable;
  lane_data_t                    read_data;

  logic                          serve_valid_q;
  logic                          serve_words_q;
  target_t                       serve_target_q;
  lane_data_t                    serve_line_q;

  // request of D, the fill first
  assign request_valid = fill_data_valid_d || tags_data_valid_d;
  assign request = fill_data_valid_d ? fill_data_request_d : tags_data_request_d;
  assign request_serve = request_valid && request.serve;

  if (L1_WAYS > 1) begin : g_ways
    assign address = ADDRESS_W'({request.set, request.way});
  end else begin : g_one_way
    /* verilator lint_off UNUSEDSIGNAL */
    way_t unused_way;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_way = request.way;
    assign address = ADDRESS_W'(request.set);
  end

  // a write enables only the columns it covers, a read every column
  always_comb begin
    for (int column = 0; column < NUM_LANES; column++) begin
      column_enable[column] = request_valid && request.access &&
          (!request.write || request.columns[column]);
    end
  end

  // column RAMs
  for (genvar column = 0; column < NUM_LANES; column++) begin : g_column
    gzws_ram_1rw #(
        .DEPTH(DEPTH),
        .WIDTH(DATA_W)
    ) u_ram (
        .clk       (clk),
        .enable    (column_enable[column]),
        .write     (request.write),
        .address   (address),
        .write_data(request.words[column]),
        .read_data (read_data[column])
    );
  end

  // serve register of S
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serve_valid_q  <= 1'b0;
      serve_words_q  <= 1'b0;
      serve_target_q <= '0;
    end else begin
      serve_valid_q <= request_serve;
      if (request_serve) begin
        serve_words_q  <= request.serve_words;
        serve_target_q <= request.target;
      end
    end
  end

  // line words of a serve that does not read the array, no reset needed
  always_ff @(posedge clk) begin
    if (request_serve && request.serve_words) begin
      serve_line_q <= request.words;
    end
  end

  assign data_gather_serve_valid_s = serve_valid_q;
  assign data_gather_serve_s.target = serve_target_q;
  assign data_gather_serve_s.line_data = serve_words_q ? serve_line_q : read_data;

endmodule
