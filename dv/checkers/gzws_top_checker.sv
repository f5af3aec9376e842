// the cover points sample the asynchronous reset on the clock, as intended
/* verilator lint_off SYNCASYNCNET */
module gzws_top_checker
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_REGS,
    parameter int NUM_COLLECTORS,
    `include "gzws_types.svh"
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                launch_warp_start_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input warp_start_t                         launch_warp_start,
    input logic                                sched_issue_valid_s1,
    input issue_t                              sched_issue_s1,
    input logic           [NUM_COLLECTORS-1:0] operand_dispatch_busy,
    input dispatch_t      [NUM_COLLECTORS-1:0] operand_dispatch_subwarp,
    input logic           [NUM_EXEC_UNITS-1:0] writeback_valid,
    input logic           [NUM_EXEC_UNITS-1:0] writeback_ready,
    input writeback_t     [NUM_EXEC_UNITS-1:0] writeback_record,
    input logic           [NUM_EXEC_UNITS-1:0] writeback_scoreboard_release_valid,
    input release_t       [NUM_EXEC_UNITS-1:0] writeback_scoreboard_release,
    input logic           [NUM_EXEC_UNITS-1:0] writeback_sched_credit_return,
    input logic           [     NUM_WARPS-1:0] scoreboard_warp_drained,
    input logic                                writeback_reconv_branch_valid,
    input branch_record_t                      writeback_reconv_branch,
    input logic                                done_valid,
    input done_t                               done
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int AluPort = int'(UNIT_ALU);

  logic       [NUM_WARPS-1:0] exit_in_collectors_q;
  count_t     [NUM_WARPS-1:0] branch_left_q;
  logic       [NUM_WARPS-1:0] in_collectors;
  logic                       issue_exit;
  logic                       issue_branch;
  logic                       issue_exec;
  int                         in_unit_q            [NUM_WARPS][NUM_EXEC_UNITS];
  logic       [NUM_WARPS-1:0] credit_owed;
  logic                       credit_underflow;
  /* verilator lint_off UNUSEDSIGNAL */
  writeback_t                 alu_record;
  /* verilator lint_on UNUSEDSIGNAL */

  assign issue_exit = sched_issue_valid_s1 && sched_issue_s1.instr.unit == UNIT_CTRL &&
      sched_issue_s1.instr.opcode == CTRL_EXIT;
  assign issue_branch = sched_issue_valid_s1 && sched_issue_s1.instr.unit == UNIT_ALU &&
      sched_issue_s1.instr.branch;
  assign issue_exec = sched_issue_valid_s1 && is_exec_unit(sched_issue_s1.instr.unit);
  assign alu_record = writeback_record[AluPort];

  // sub-warps charged to each unit per warp, returned by retirement
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (in_unit_q[warp, unit]) in_unit_q[warp][unit] = 0;
    end else begin
      for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
        if (writeback_sched_credit_return[unit]) begin
          in_unit_q[writeback_scoreboard_release[unit].warp][unit]--;
        end
      end
      if (issue_exec) begin
        in_unit_q[sched_issue_s1.warp][int'(sched_issue_s1.instr.unit)] +=
            int'(sched_issue_s1.count);
      end
    end
  end

  always_comb begin
    credit_underflow = 1'b0;
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      if (writeback_sched_credit_return[unit] &&
          in_unit_q[writeback_scoreboard_release[unit].warp][unit] <= 0) begin
        credit_underflow = 1'b1;
      end
    end
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      credit_owed[warp] = 1'b0;
      for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
        credit_owed[warp] |= in_unit_q[warp][unit] != 0;
      end
    end
  end

  // credits and drain agree
  a_credit_return_charged :
  assert property (@(posedge clk) disable iff (!rst_n) !credit_underflow)
  else $error("unit credit returned for a sub-warp never charged");

  a_release_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      writeback_scoreboard_release_valid == writeback_sched_credit_return)
  else $error("release without its credit return");

  a_drained_no_credit :
  assert property (@(posedge clk) disable iff (!rst_n) (scoreboard_warp_drained & credit_owed) == '0)
  else $error("warp drained with unit credits still charged");

  always_comb begin
    in_collectors = '0;
    for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
      if (operand_dispatch_busy[collector]) begin
        in_collectors[operand_dispatch_subwarp[collector].tag.warp] = 1'b1;
      end
    end
  end

  // collectors held at exit, and branch records still owed, per warp
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_in_collectors_q <= '0;
      branch_left_q <= '0;
    end else begin
      if (issue_exit) begin
        exit_in_collectors_q[sched_issue_s1.warp] <= in_collectors[sched_issue_s1.warp];
      end
      if (issue_branch) begin
        branch_left_q[sched_issue_s1.warp] <= sched_issue_s1.count;
      end
      if (writeback_reconv_branch_valid && branch_left_q[writeback_reconv_branch.warp] != '0) begin
        branch_left_q[writeback_reconv_branch.warp] <=
            branch_left_q[writeback_reconv_branch.warp] - 1'b1;
      end
      if (launch_warp_start_valid) begin
        exit_in_collectors_q[launch_warp_start.warp] <= 1'b0;
        branch_left_q[launch_warp_start.warp] <= '0;
      end
    end
  end

  // test plan cover points
  c_done_after_exit_in_collectors :
  cover property (@(posedge clk) disable iff (!rst_n)
      done_valid && !done.trapped && exit_in_collectors_q[done.warp]);

  c_nodest_record_in_branch :
  cover property (@(posedge clk) disable iff (!rst_n)
      writeback_valid[AluPort] && writeback_ready[AluPort] && !alu_record.tag.branch &&
      !alu_record.tag.dst_valid && branch_left_q[alu_record.tag.warp] != '0);

endmodule

bind gzws_top gzws_top_checker #(
    .NUM_WARPS     (NUM_WARPS),
    .WARP_WIDTH    (WARP_WIDTH),
    .NUM_LANES     (NUM_LANES),
    .NUM_REGS      (NUM_REGS),
    .NUM_COLLECTORS(NUM_COLLECTORS)
) u_top_checker (.*);
