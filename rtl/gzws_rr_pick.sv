module gzws_rr_pick #(
    parameter int NUM_REQUESTS = 4,
    parameter int PAYLOAD_W = 1,
    localparam int INDEX_W = (NUM_REQUESTS > 1) ? $clog2(NUM_REQUESTS) : 1
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [NUM_REQUESTS-1:0]                request,
    input  logic [NUM_REQUESTS-1:0][PAYLOAD_W-1:0] request_payload,
    output logic [NUM_REQUESTS-1:0]                grant,
    output logic                                   grant_valid,
    output logic [     INDEX_W-1:0]                grant_index,
    output logic                                   pick_valid,
    output logic [   PAYLOAD_W-1:0]                pick_payload
);

  logic                 valid_q;
  logic [PAYLOAD_W-1:0] payload_q;

  gzws_rr_arbiter #(
      .NUM_REQUESTS(NUM_REQUESTS)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (1'b1),
      .grant      (grant),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

  // granted payload, presented in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q   <= 1'b0;
      payload_q <= '0;
    end else begin
      valid_q <= grant_valid;
      if (grant_valid) begin
        payload_q <= request_payload[grant_index];
      end
    end
  end

  assign pick_valid   = valid_q;
  assign pick_payload = payload_q;

endmodule
