module gzws_rr_pick_checker #(
    parameter int NUM_REQUESTS = 4,
    parameter int PAYLOAD_W = 1,
    localparam int INDEX_W = (NUM_REQUESTS > 1) ? $clog2(NUM_REQUESTS) : 1,
    localparam int WAIT_W = $clog2(NUM_REQUESTS + 1)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [NUM_REQUESTS-1:0]                request,
    input logic [NUM_REQUESTS-1:0][PAYLOAD_W-1:0] request_payload,
    input logic [NUM_REQUESTS-1:0]                grant,
    input logic                                   grant_valid,
    input logic [     INDEX_W-1:0]                grant_index,
    input logic                                   pick_valid,
    input logic [   PAYLOAD_W-1:0]                pick_payload
);

  // disable iff reads the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */

  // grant
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant) && (grant & ~request) == '0);

  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (request != '0));

  a_grant_index :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant[grant_index]);

  // output register
  logic [PAYLOAD_W-1:0] granted_payload;

  assign granted_payload = request_payload[grant_index];

  a_pick_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |=> pick_valid && pick_payload == $past(
      granted_payload
  ));

  a_pick_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !grant_valid |=> !pick_valid);

  // a request that stays up is granted within NUM_REQUESTS cycles
  for (genvar index = 0; index < NUM_REQUESTS; index++) begin : g_request
    logic [WAIT_W-1:0] wait_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= '0;
      end else if (request[index] && !grant[index]) begin
        wait_q <= wait_q + 1'b1;
      end else begin
        wait_q <= '0;
      end
    end

    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q < WAIT_W'(NUM_REQUESTS));
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gzws_rr_pick gzws_rr_pick_checker #(
    .NUM_REQUESTS(NUM_REQUESTS),
    .PAYLOAD_W   (PAYLOAD_W)
) u_rr_pick_checker (.*);
