module gzws_reconv_report
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_REGS,
    `include "gzws_types.svh"
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        launch_warp_start_valid,
    // only the warp and workgroup fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  warp_start_t                 launch_warp_start,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NUM_WARPS-1:0] reconv_report_trap,
    input  trap_cause_e [NUM_WARPS-1:0] reconv_report_trap_cause,
    input  pc_t         [NUM_WARPS-1:0] reconv_report_trap_pc,
    input  logic        [NUM_WARPS-1:0] reconv_report_done,
    output logic        [NUM_WARPS-1:0] report_reconv_done_grant,
    output logic                        report_reconv_done_grant_valid,
    output warp_t                       report_reconv_done_grant_warp,
    output warp_t       [NUM_WARPS-1:0] report_reconv_workgroup,
    output logic                        done_valid,
    output done_t                       done,
    output logic                        reconv_csr_trap_valid,
    output trap_t                       reconv_csr_trap
);

  trap_cause_e                 trap_cause_q [NUM_WARPS];
  logic                        trap_report_q[NUM_WARPS];
  logic                        trapped_q    [NUM_WARPS];
  warp_t       [NUM_WARPS-1:0] workgroup_q;
  logic        [NUM_WARPS-1:0] trap_request;
  trap_t       [NUM_WARPS-1:0] trap_payload;
  logic        [NUM_WARPS-1:0] trap_grant;
  logic        [NUM_WARPS-1:0] done_request;
  done_t       [NUM_WARPS-1:0] done_payload;

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp
    logic start;

    assign start = launch_warp_start_valid && launch_warp_start.warp == warp_t'(w);

    // a trapped warp reports its trap before its completion
    assign trap_request[w] = trap_report_q[w];
    assign trap_payload[w].cause = trap_cause_q[w];
    assign trap_payload[w].warp = warp_t'(w);
    assign trap_payload[w].pc = reconv_report_trap_pc[w];
    assign done_request[w] = reconv_report_done[w] && !trap_report_q[w];
    assign done_payload[w].warp = warp_t'(w);
    assign done_payload[w].workgroup = workgroup_q[w];
    assign done_payload[w].trapped = trapped_q[w];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        trap_cause_q[w] <= TRAP_NONE;
        trap_report_q[w] <= 1'b0;
        trapped_q[w] <= 1'b0;
        workgroup_q[w] <= '0;
      end else if (start) begin
        trap_report_q[w] <= 1'b0;
        trapped_q[w] <= 1'b0;
        workgroup_q[w] <= launch_warp_start.workgroup;
      end else if (reconv_report_trap[w]) begin
        trap_report_q[w] <= 1'b1;
        trapped_q[w] <= 1'b1;
        trap_cause_q[w] <= reconv_report_trap_cause[w];
      end else if (trap_grant[w]) begin
        trap_report_q[w] <= 1'b0;
      end
    end
  end

  // one trap report and one completion per cycle, each from a register
  /* verilator lint_off PINCONNECTEMPTY */
  gzws_rr_pick #(
      .NUM_REQUESTS(NUM_WARPS),
      .PAYLOAD_W   ($bits(trap_t))
  ) u_trap_pick (
      .clk            (clk),
      .rst_n          (rst_n),
      .request        (trap_request),
      .request_payload(trap_payload),
      .grant          (trap_grant),
      .grant_valid    (),
      .grant_index    (),
      .pick_valid     (reconv_csr_trap_valid),
      .pick_payload   (reconv_csr_trap)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  gzws_rr_pick #(
      .NUM_REQUESTS(NUM_WARPS),
      .PAYLOAD_W   ($bits(done_t))
  ) u_done_pick (
      .clk            (clk),
      .rst_n          (rst_n),
      .request        (done_request),
      .request_payload(done_payload),
      .grant          (report_reconv_done_grant),
      .grant_valid    (report_reconv_done_grant_valid),
      .grant_index    (report_reconv_done_grant_warp),
      .pick_valid     (done_valid),
      .pick_payload   (done)
  );

  assign report_reconv_workgroup = workgroup_q;

endmodule
