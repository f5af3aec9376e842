module gzws_reconv_formal
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_REGS,
    parameter int STACK_DEPTH,
    parameter variant_e VARIANT,
    // slots that may be launched, counted from the watched warp
    parameter int LAUNCHED = 2,
    localparam int DEPTH_W = $clog2(STACK_DEPTH + 1),
    localparam int STACK_RAM_ADDR_W = $clog2(NUM_WARPS * STACK_DEPTH),
    `include "gzws_types.svh"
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
  logic        [       NUM_WARPS-1:0] reconv_sched_stopped;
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

  gzws_reconv #(
      .NUM_WARPS  (NUM_WARPS),
      .WARP_WIDTH (WARP_WIDTH),
      .NUM_LANES  (NUM_LANES),
      .NUM_REGS   (NUM_REGS),
      .STACK_DEPTH(STACK_DEPTH),
      .VARIANT    (VARIANT)
  ) u_reconv (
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
      .reconv_sched_stopped         (reconv_sched_stopped),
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

  // invariants that make the proof inductive
  localparam logic [STATE_W-1:0] StateWriteReconv = 4'd4;
  localparam logic [STATE_W-1:0] StateWriteTaken = 4'd5;
  localparam logic [STATE_W-1:0] StatePop = 4'd6;
  localparam logic [STATE_W-1:0] StatePopWait = 4'd7;
  localparam logic [STATE_W-1:0] StateDone = 4'd12;

  function automatic logic [DEPTH_W:0] grown_depth(logic [DEPTH_W-1:0] depth, logic same_rpc,
                                                   logic taken_at_rpc, logic fall_at_rpc);
    return (DEPTH_W + 1)'(depth) + (DEPTH_W + 1)'(!taken_at_rpc) + (DEPTH_W + 1)'(!fall_at_rpc) -
        (DEPTH_W + 1)'(same_rpc);
  endfunction

  function automatic logic [STACK_RAM_ADDR_W-1:0] level_address(warp_t warp,
                                                                logic [DEPTH_W-1:0] level);
    return STACK_RAM_ADDR_W'(warp) * STACK_RAM_ADDR_W'(STACK_DEPTH) + STACK_RAM_ADDR_W'(level) -
        1'b1;
  endfunction

  logic  [NUM_WARPS-1:0] read_issued;
  logic  [NUM_WARPS-1:0] read_returning;
  logic  [NUM_WARPS-1:0] read_returned;
  logic                  tracked_write;
  logic                  watch_diverged;
  logic                  watch_armed;
  mask_t                 watch_mask;
  logic  [  DEPTH_W-1:0] watch_depth;
  logic  [  STATE_W-1:0] watch_state;

  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      read_issued[warp] = u_reconv.u_stack.ram_enable && !u_reconv.u_stack.ram_access.write &&
          u_reconv.u_stack.ram_access.warp == warp_t'(warp);
      read_returning[warp] = u_reconv.u_stack.read_valid_q &&
          u_reconv.u_stack.read_warp_q == warp_t'(warp);
      read_returned[warp] = u_reconv.u_stack.return_valid_q &&
          u_reconv.u_stack.return_warp_q == warp_t'(warp);
    end
    tracked_write = u_reconv.u_stack.ram_enable && u_reconv.u_stack.ram_access.write &&
        u_reconv.u_stack.ram_access.address == watch_address;
    watch_diverged = u_reconv.u_reconv_mask_checker.diverged_q[watch_warp_q][watch_level_q];
    watch_armed = u_reconv.u_reconv_mask_checker.armed_q[watch_warp_q][watch_level_q];
    watch_mask = u_reconv.u_reconv_mask_checker.diverged_mask_q[watch_warp_q][watch_level_q];
    watch_depth = u_reconv.top_q[watch_warp_q].depth;
    watch_state = u_reconv.state_q[watch_warp_q];
  end

  // every warp: state, depth, pending branch and its stack accesses
  for (genvar warp = 0; warp < NUM_WARPS; warp++) begin : g_warp_lemmas
    always_comb begin
      if (rst_n) begin
        automatic logic [STATE_W-1:0] state = u_reconv.state_q[warp];
        automatic logic [DEPTH_W-1:0] depth = u_reconv.top_q[warp].depth;
        automatic logic same_rpc = u_reconv.branch_q[warp].same_rpc;
        automatic logic taken_at_rpc = u_reconv.branch_q[warp].taken_at_rpc;
        automatic logic fall_at_rpc = u_reconv.branch_q[warp].fall_at_rpc;
        automatic logic write_taken = !taken_at_rpc && !fall_at_rpc;
        automatic logic [DEPTH_W:0] grown = grown_depth(depth, same_rpc, taken_at_rpc, fall_at_rpc);

        l_state : assert (state <= StateDone);
        if (state != StateIdle) begin
          l_depth : assert (depth >= DEPTH_W'(1) && depth <= DEPTH_W'(STACK_DEPTH));
          l_exited :
          assert (u_reconv.u_reconv_mask_checker.exited_q[warp] == u_reconv.exited_q[warp]);
        end
        if (state >= StateBranch && state <= StateWriteTaken) begin
          l_overflow :
          assert (u_reconv.branch_q[warp].overflow ==
                  ((!taken_at_rpc || !fall_at_rpc) && grown > (DEPTH_W + 1)'(STACK_DEPTH)));
        end
        if (state == StateWriteReconv) begin
          l_write_reconv :
          assert (!same_rpc && !(taken_at_rpc && fall_at_rpc) && !u_reconv.branch_q[warp].overflow);
        end
        if (state == StateWriteTaken) begin
          l_write_taken : assert (write_taken && !u_reconv.branch_q[warp].overflow);
        end
        if (state == StatePop || state == StatePopWait) begin
          l_pop_depth : assert (depth >= DEPTH_W'(2));
        end

        // one stack read at most per warp, only while it waits for it
        l_read_one :
        assert (int'(read_issued[warp]) + int'(read_returning[warp]) + int'(read_returned[warp]) <=
                1);
        if (read_issued[warp] || read_returning[warp] || read_returned[warp]) begin
          l_read_state : assert (state == StatePopWait);
        end
        if (read_issued[warp]) begin
          l_read_address :
          assert (u_reconv.u_stack.ram_access.address == level_address(
              warp_t'(warp), depth - 1'b1
          ));
        end
      end
    end
  end

  // a write never reaches the region of another warp
  always_comb begin
    if (rst_n) begin
      if (u_reconv.u_stack.ram_enable) begin
        l_write_region :
        assert (u_reconv.u_stack.ram_access.address >= level_address(
            u_reconv.u_stack.ram_access.warp, 1
        ) && u_reconv.u_stack.ram_access.address <= level_address(
            u_reconv.u_stack.ram_access.warp, DEPTH_W'(STACK_DEPTH)
        ));
      end
    end
  end

  // the watched level against its shadow mask in the checker
  always_comb begin
    if (rst_n) begin
      if (watch_diverged && !watch_armed) begin
        l_diverged_depth :
        assert (watch_depth > watch_level_q ||
                ((watch_state == StateWriteReconv || watch_state == StateWriteTaken) &&
                 watch_depth == watch_level_q));
      end
      if (watch_diverged && !watch_armed && watch_depth == watch_level_q) begin
        l_diverged_branch : assert (!u_reconv.branch_q[watch_warp_q].same_rpc);
      end
      if (watch_diverged && watch_state == StateWriteReconv && watch_depth == watch_level_q) begin
        l_diverged_top :
        assert (u_reconv.u_reconv_mask_checker.entered_q[watch_warp_q] &&
                u_reconv.top_q[watch_warp_q].active == watch_mask);
      end
      if (watch_state == StateWriteReconv && watch_depth == watch_level_q &&
          u_reconv.u_reconv_mask_checker.entered_q[watch_warp_q]) begin
        l_diverged_seen : assert (watch_diverged);
      end
      if (watch_armed) begin
        l_armed : assert (watch_diverged && watch_depth >= watch_level_q && !tracked_write);
      end
      if (watch_diverged && tracked_write) begin
        l_tracked_write : assert (u_reconv.u_stack.ram_access.word[WARP_WIDTH-1:0] == watch_mask);
      end
      if (watch_diverged && !tracked_write &&
          !(watch_state == StateWriteReconv && watch_depth == watch_level_q)) begin
        l_tracked_word : assert (u_reconv.u_stack.u_ram.tracked_word[WARP_WIDTH-1:0] == watch_mask);
      end
      if (watch_armed && watch_depth == watch_level_q + 1'b1) begin
        if (read_returning[watch_warp_q]) begin
          l_read_data : assert (u_reconv.u_stack.ram_read_data[WARP_WIDTH-1:0] == watch_mask);
        end
        if (read_returned[watch_warp_q]) begin
          l_return_word : assert (u_reconv.u_stack.return_word_q[WARP_WIDTH-1:0] == watch_mask);
        end
      end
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
