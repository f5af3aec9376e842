module gzws_reconv_stack
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_REGS,
    parameter int STACK_DEPTH,
    localparam int STACK_RAM_DEPTH = NUM_WARPS * STACK_DEPTH,
    localparam int STACK_RAM_ADDR_W = $clog2(STACK_RAM_DEPTH),
    localparam int STACK_WORD_W = 2 * PC_W + WARP_WIDTH,
    `include "gzws_types.svh"
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic  [   NUM_WARPS-1:0]                       reconv_stack_request,
    input  logic  [   NUM_WARPS-1:0]                       reconv_stack_write,
    input  logic  [   NUM_WARPS-1:0][STACK_RAM_ADDR_W-1:0] reconv_stack_address,
    input  logic  [   NUM_WARPS-1:0][    STACK_WORD_W-1:0] reconv_stack_word,
    output logic  [   NUM_WARPS-1:0]                       stack_reconv_grant,
    output logic                                           stack_reconv_read_valid,
    output warp_t                                          stack_reconv_read_warp,
    output logic  [STACK_WORD_W-1:0]                       stack_reconv_read_word
);

  typedef struct packed {
    warp_t                       warp;
    logic                        write;
    logic [STACK_RAM_ADDR_W-1:0] address;
    logic [STACK_WORD_W-1:0]     word;
  } access_t;

  access_t [   NUM_WARPS-1:0] request_access;
  logic                       ram_enable;
  access_t                    ram_access;
  logic    [STACK_WORD_W-1:0] ram_read_data;
  logic                       read_valid_q;
  warp_t                      read_warp_q;
  logic                       return_valid_q;
  warp_t                      return_warp_q;
  logic    [STACK_WORD_W-1:0] return_word_q;

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp
    assign request_access[w].warp = warp_t'(w);
    assign request_access[w].write = reconv_stack_write[w];
    assign request_access[w].address = reconv_stack_address[w];
    assign request_access[w].word = reconv_stack_word[w];
  end

  // request, RAM access and read return each take one registered stage, and the warp travels
  // in the payload, so the grant index is left open
  /* verilator lint_off PINCONNECTEMPTY */
  gzws_rr_pick #(
      .NUM_REQUESTS(NUM_WARPS),
      .PAYLOAD_W   ($bits(access_t))
  ) u_pick (
      .clk            (clk),
      .rst_n          (rst_n),
      .request        (reconv_stack_request),
      .request_payload(request_access),
      .grant          (stack_reconv_grant),
      .grant_valid    (),
      .grant_index    (),
      .pick_valid     (ram_enable),
      .pick_payload   (ram_access)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q   <= 1'b0;
      return_valid_q <= 1'b0;
    end else begin
      read_valid_q   <= ram_enable && !ram_access.write;
      return_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_enable) begin
      read_warp_q <= ram_access.warp;
    end
    if (read_valid_q) begin
      return_warp_q <= read_warp_q;
      return_word_q <= ram_read_data;
    end
  end

  gzws_ram_1rw #(
      .DEPTH(STACK_RAM_DEPTH),
      .WIDTH(STACK_WORD_W)
  ) u_ram (
      .clk       (clk),
      .enable    (ram_enable),
      .write     (ram_access.write),
      .address   (ram_access.address),
      .write_data(ram_access.word),
      .read_data (ram_read_data)
  );

  assign stack_reconv_read_valid = return_valid_q;
  assign stack_reconv_read_warp  = return_warp_q;
  assign stack_reconv_read_word  = return_word_q;

endmodule
