module gzws_reconv_stack
  import gzws_pkg::*;
(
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

  logic                         grant_valid;
  warp_t                        grant_warp;
  logic                         ram_enable_q;
  logic                         ram_write_q;
  logic  [STACK_RAM_ADDR_W-1:0] ram_address_q;
  logic  [    STACK_WORD_W-1:0] ram_word_q;
  warp_t                        ram_warp_q;
  logic  [    STACK_WORD_W-1:0] ram_read_data;
  logic                         read_valid_q;
  warp_t                        read_warp_q;
  logic                         return_valid_q;
  warp_t                        return_warp_q;
  logic  [    STACK_WORD_W-1:0] return_word_q;

  gzws_rr_arbiter #(
      .NUM_REQUESTS(NUM_WARPS)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (reconv_stack_request),
      .advance    (1'b1),
      .grant      (stack_reconv_grant),
      .grant_valid(grant_valid),
      .grant_index(grant_warp)
  );

  // request, RAM access and read return each take one registered stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_enable_q <= 1'b0;
      ram_write_q <= 1'b0;
      read_valid_q <= 1'b0;
      return_valid_q <= 1'b0;
    end else begin
      ram_enable_q <= grant_valid;
      ram_write_q <= grant_valid && reconv_stack_write[grant_warp];
      read_valid_q <= ram_enable_q && !ram_write_q;
      return_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      ram_address_q <= reconv_stack_address[grant_warp];
      ram_word_q <= reconv_stack_word[grant_warp];
      ram_warp_q <= grant_warp;
    end
    if (ram_enable_q) begin
      read_warp_q <= ram_warp_q;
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
      .enable    (ram_enable_q),
      .write     (ram_write_q),
      .address   (ram_address_q),
      .write_data(ram_word_q),
      .read_data (ram_read_data)
  );

  assign stack_reconv_read_valid = return_valid_q;
  assign stack_reconv_read_warp  = return_warp_q;
  assign stack_reconv_read_word  = return_word_q;

endmodule
