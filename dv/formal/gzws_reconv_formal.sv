module gzws_reconv_formal
  import gzws_pkg::*;
#(
    // slots that may be launched, counted from the watched warp
    parameter int LAUNCHED = 2
) (
    input logic                           clk,
    input logic           [NUM_WARPS-1:0] ibuf_head_valid,
    input pc_t            [NUM_WARPS-1:0] ibuf_head_pc,
    input logic                           issue_valid,
    input issue_t                         issue,
    input logic                           branch_valid,
    input branch_record_t                 branch,
    input logic           [NUM_WARPS-1:0] warp_drained,
    input logic                           start_valid,
    input warp_start_t                    start,
    input warp_t                          watch_warp,
    input logic           [  DEPTH_W-1:0] watch_level
);

  localparam int STATE_W = 4;
  localparam logic [STATE_W-1:0] StateIdle = 4'd0;
  localparam logic [STATE_W-1:0] StateBranch = 4'd2;

  logic                               started_q = 1'b0;
  logic                               rst_n;
  instr_t      [       NUM_WARPS-1:0] ibuf_head_instr;
  issue_t                             sched_issue_s1;
  logic        [       NUM_WARPS-1:0] reconv_sched_ready;
  mask_t       [       NUM_WARPS-1:0] reconv_sched_mask;
  count_t      [       NUM_WARPS-1:0] reconv_sched_count;
  logic        [       NUM_WARPS-1:0] reconv_sched_barrier_wait;
  logic        [       NUM_WARPS-1:0] reconv_warp_live;
  logic                               reconv_ibuf_ctrl_valid;
  fetch_ctrl_t                        reconv_ibuf_ctrl;
  logic                               done_valid;
  done_t                              done;
  logic                               reconv_csr_trap_valid;
  trap_t                              reconv_csr_trap;
  logic        [       NUM_WARPS-1:0] ready_q;
  logic        [       NUM_WARPS-1:0] issued_q;
  warp_t                              watch_warp_q;
  logic        [         DEPTH_W-1:0] watch_level_q;
  logic        [STACK_RAM_ADDR_W-1:0] watch_address;

  // reset in the first cycle only
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // buffer heads carry only a pc
  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      ibuf_head_instr[warp] = '0;
      ibuf_head_instr[warp].pc = ibuf_head_pc[warp];
    end
  end

  // the scheduler issues a warp that was ready in the previous cycle, at most every other cycle,
  // with the mask and sub-warp count it read there
  always_ff @(posedge clk) begin
    ready_q  <= reconv_sched_ready;
    issued_q <= '0;
    if (issue_valid) begin
      issued_q[issue.warp] <= 1'b1;
    end
  end

  always_comb begin
    sched_issue_s1 = issue;
    sched_issue_s1.mask = reconv_sched_mask[issue.warp];
    if (rst_n && issue_valid) begin
      assume (started_q && ready_q[issue.warp] && !issued_q[issue.warp]);
      assume (issue.count == reconv_sched_count[issue.warp]);
    end
  end

  // one branch record per sub-warp, only while the branch is owed records
  always_comb begin
    if (rst_n && branch_valid) begin
      assume (u_reconv.state_q[branch.warp] == StateBranch);
      assume (u_reconv.remaining_q[branch.warp] >
              count_t'(u_reconv.merge_valid_q && u_reconv.merge_warp_q == branch.warp));
    end
  end

  // launches into idle slots with a non-empty mask
  always_comb begin
    if (rst_n && start_valid) begin
      assume (u_reconv.state_q[start.warp] == StateIdle);
      assume (start.mask != '0);
      assume (warp_t'(start.warp - watch_warp_q) < warp_t'(LAUNCHED));
    end
  end

  // the watched level is fixed for the whole trace and is the one word the stack RAM keeps
  always_ff @(posedge clk) begin
    if (!started_q) begin
      watch_warp_q  <= watch_warp;
      watch_level_q <= watch_level;
    end
  end

  always_comb begin
    watch_address = STACK_RAM_ADDR_W'(watch_warp_q) * STACK_RAM_ADDR_W'(STACK_DEPTH) +
        STACK_RAM_ADDR_W'(watch_level_q) - 1'b1;
    if (started_q) begin
      assume (watch_level_q >= DEPTH_W'(1) && watch_level_q <= DEPTH_W'(STACK_DEPTH));
      assume (u_reconv.u_stack.u_ram.tracked_address == watch_address);
    end
  end

  gzws_reconv u_reconv (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .ibuf_head_valid              (ibuf_head_valid),
      .ibuf_head_instr              (ibuf_head_instr),
      .sched_issue_valid_s1         (issue_valid),
      .sched_issue_s1               (sched_issue_s1),
      .writeback_reconv_branch_valid(branch_valid),
      .writeback_reconv_branch      (branch),
      .scoreboard_warp_drained      (warp_drained),
      .launch_warp_start_valid      (start_valid),
      .launch_warp_start            (start),
      .reconv_sched_ready           (reconv_sched_ready),
      .reconv_sched_mask            (reconv_sched_mask),
      .reconv_sched_count           (reconv_sched_count),
      .reconv_sched_barrier_wait    (reconv_sched_barrier_wait),
      .reconv_warp_live             (reconv_warp_live),
      .reconv_ibuf_ctrl_valid       (reconv_ibuf_ctrl_valid),
      .reconv_ibuf_ctrl             (reconv_ibuf_ctrl),
      .done_valid                   (done_valid),
      .done                         (done),
      .reconv_csr_trap_valid        (reconv_csr_trap_valid),
      .reconv_csr_trap              (reconv_csr_trap)
  );

  // the watched level reconverges to its diverged mask less the exited threads
  always_comb begin
    if (rst_n) begin
      a_mask_reconverged :
      assert (u_reconv.u_reconv_mask_checker.mask_reconverged_ok[watch_warp_q][watch_level_q]);
      a_mask_exited : assert (&u_reconv.u_reconv_mask_checker.mask_exited_ok);
    end
  end

  // cases the proof must reach
  logic returned;
  logic returned_after_exit;
  logic returned_nested;

  always_comb begin
    automatic logic armed = u_reconv.u_reconv_mask_checker.armed_q[watch_warp_q][watch_level_q];
    automatic logic [DEPTH_W-1:0] depth = u_reconv.top_q[watch_warp_q].depth;
    automatic
    mask_t
    diverged = u_reconv.u_reconv_mask_checker.diverged_mask_q[watch_warp_q][watch_level_q];
    returned = armed && depth == watch_level_q && u_reconv.top_q[watch_warp_q].active != '0;
    returned_after_exit = returned && u_reconv.top_q[watch_warp_q].active != diverged;
    returned_nested = returned && watch_level_q == DEPTH_W'(2);
  end

  always_comb begin
    if (rst_n) begin
      c_returned : cover (returned);
      c_returned_after_exit : cover (returned_after_exit);
      c_returned_nested : cover (returned_nested);
    end
  end

endmodule
