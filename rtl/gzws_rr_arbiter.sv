module gzws_rr_arbiter #(
    parameter int NUM_REQUESTS = 4,
    localparam int INDEX_W = (NUM_REQUESTS > 1) ? $clog2(NUM_REQUESTS) : 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [NUM_REQUESTS-1:0] request,
    input  logic                    advance,
    output logic [NUM_REQUESTS-1:0] grant,
    output logic                    grant_valid,
    output logic [     INDEX_W-1:0] grant_index
);

  // priority starts one above the last grant
  logic [NUM_REQUESTS-1:0] priority_mask_q;
  logic [NUM_REQUESTS-1:0] masked_request;
  logic [NUM_REQUESTS-1:0] masked_grant;
  logic [NUM_REQUESTS-1:0] plain_grant;

  assign masked_request = request & priority_mask_q;
  assign masked_grant = masked_request & (~masked_request + 1'b1);
  assign plain_grant = request & (~request + 1'b1);
  assign grant = (masked_request != '0) ? masked_grant : plain_grant;
  assign grant_valid = request != '0;

  always_comb begin
    grant_index = '0;
    for (int index = 0; index < NUM_REQUESTS; index++) begin
      if (grant[index]) begin
        grant_index = INDEX_W'(index);
      end
    end
  end

  // mask of every position above the granted one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask_q <= '1;
    end else if (advance && grant_valid) begin
      priority_mask_q <= ~((grant << 1) - 1'b1) & ~grant;
    end
  end

endmodule
