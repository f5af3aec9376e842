module gzws_reconv_barrier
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
    input  logic        [NUM_WARPS-1:0] reconv_barrier_wait,
    input  warp_t       [NUM_WARPS-1:0] reconv_barrier_workgroup,
    input  logic        [NUM_WARPS-1:0] scoreboard_warp_drained,
    input  logic                        reconv_barrier_complete_valid,
    input  warp_t                       reconv_barrier_complete_warp,
    output logic        [NUM_WARPS-1:0] barrier_reconv_release
);

  typedef logic [WG_SIZE_W-1:0] group_count_t;

  logic         [NUM_WARPS-1:0] arrived_q;
  logic         [NUM_WARPS-1:0] arrive_request;
  logic         [NUM_WARPS-1:0] arrive_grant;
  logic                         arrive_grant_valid;
  warp_t                        arrive_grant_warp;
  warp_t                        arrive_group;
  warp_t                        complete_group;
  group_count_t                 group_size_q       [NUM_WARPS];
  group_count_t                 group_arrived_q    [NUM_WARPS];
  group_count_t                 group_completed_q  [NUM_WARPS];
  logic         [NUM_WARPS-1:0] group_open;

  // a warp counts as arrived only once drained, one arrival per cycle
  assign arrive_request = reconv_barrier_wait & ~arrived_q & scoreboard_warp_drained;

  gzws_rr_arbiter #(
      .NUM_REQUESTS(NUM_WARPS)
  ) u_arrive_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (arrive_request),
      .advance    (1'b1),
      .grant      (arrive_grant),
      .grant_valid(arrive_grant_valid),
      .grant_index(arrive_grant_warp)
  );

  assign arrive_group   = reconv_barrier_workgroup[arrive_grant_warp];
  assign complete_group = reconv_barrier_workgroup[reconv_barrier_complete_warp];

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp
    logic start;

    assign start = launch_warp_start_valid && launch_warp_start.warp == warp_t'(w);
    assign barrier_reconv_release[w] = reconv_barrier_wait[w] && arrived_q[w] &&
        group_open[reconv_barrier_workgroup[w]];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        arrived_q[w] <= 1'b0;
      end else if (start || barrier_reconv_release[w]) begin
        arrived_q[w] <= 1'b0;
      end else if (arrive_grant[w]) begin
        arrived_q[w] <= 1'b1;
      end
    end
  end

  // exited warps count towards the barrier, the index is reused only once all have completed
  for (genvar g = 0; g < NUM_WARPS; g++) begin : g_group
    logic arrive;
    logic complete;
    logic last_completion;

    assign arrive = arrive_grant_valid && arrive_group == warp_t'(g);
    assign complete = reconv_barrier_complete_valid && complete_group == warp_t'(g);
    assign last_completion = group_completed_q[g] + 1'b1 == group_size_q[g];
    assign group_open[g] = group_arrived_q[g] != '0 &&
        (WG_SIZE_W + 1)'(group_arrived_q[g]) + (WG_SIZE_W + 1)'(group_completed_q[g]) ==
        (WG_SIZE_W + 1)'(group_size_q[g]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_size_q[g] <= '0;
        group_arrived_q[g] <= '0;
        group_completed_q[g] <= '0;
      end else begin
        if (launch_warp_start_valid && launch_warp_start.workgroup == warp_t'(g)) begin
          group_size_q[g] <= launch_warp_start.workgroup_size;
        end
        if (group_open[g]) begin
          group_arrived_q[g] <= '0;
        end else if (arrive) begin
          group_arrived_q[g] <= group_arrived_q[g] + 1'b1;
        end
        if (complete) begin
          group_completed_q[g] <= last_completion ? '0 : group_completed_q[g] + 1'b1;
        end
      end
    end
  end

endmodule
