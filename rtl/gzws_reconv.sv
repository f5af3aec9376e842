module gzws_reconv
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_REGS,
    parameter int STACK_DEPTH,
    parameter variant_e VARIANT,
    `include "gzws_types.svh"
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic           [NUM_WARPS-1:0] ibuf_head_valid,
    input  instr_t         [NUM_WARPS-1:0] ibuf_head_instr,
    input  logic                           sched_issue_valid_s1,
    /* verilator lint_off UNUSEDSIGNAL */
    input  issue_t                         sched_issue_s1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           writeback_reconv_branch_valid,
    input  branch_record_t                 writeback_reconv_branch,
    input  logic           [NUM_WARPS-1:0] scoreboard_warp_drained,
    input  logic                           launch_warp_start_valid,
    input  warp_start_t                    launch_warp_start,
    output logic           [NUM_WARPS-1:0] reconv_sched_ready,
    output mask_t          [NUM_WARPS-1:0] reconv_sched_mask,
    output count_t         [NUM_WARPS-1:0] reconv_sched_count,
    output logic           [NUM_WARPS-1:0] reconv_sched_barrier_wait,
    output logic           [NUM_WARPS-1:0] reconv_sched_stopped,
    output logic           [NUM_WARPS-1:0] reconv_warp_live,
    output logic                           reconv_ibuf_ctrl_valid,
    output fetch_ctrl_t                    reconv_ibuf_ctrl,
    output logic                           done_valid,
    output done_t                          done,
    output logic                           reconv_csr_trap_valid,
    output trap_t                          reconv_csr_trap
);

  localparam int DEPTH_W = $clog2(STACK_DEPTH + 1);
  localparam int STACK_RAM_ADDR_W = $clog2(NUM_WARPS * STACK_DEPTH);

  typedef logic [DEPTH_W-1:0] depth_t;
  typedef logic [STACK_RAM_ADDR_W-1:0] stack_address_t;

  typedef struct packed {
    pc_t   pc;
    pc_t   rpc;
    mask_t mask;
  } stack_word_t;

  // top of stack, the mask already excludes exited threads
  typedef struct packed {
    pc_t    rpc;
    mask_t  active;
    depth_t depth;
  } top_t;

  // pending branch, classified at issue because the top cannot change until it resolves
  typedef struct packed {
    pc_t  pc;
    pc_t  target;
    pc_t  rpc;
    logic same_rpc;
    logic taken_at_rpc;
    logic fall_at_rpc;
    logic overflow;
  } branch_t;

  typedef enum logic [3:0] {
    WARP_IDLE         = 4'd0,
    WARP_RUN          = 4'd1,
    WARP_BRANCH       = 4'd2,
    WARP_RESOLVE      = 4'd3,
    WARP_WRITE_RECONV = 4'd4,
    WARP_WRITE_TAKEN  = 4'd5,
    WARP_POP          = 4'd6,
    WARP_POP_WAIT     = 4'd7,
    WARP_FETCH        = 4'd8,
    WARP_BARRIER      = 4'd9,
    WARP_STOP         = 4'd10,
    WARP_DRAIN        = 4'd11,
    WARP_DONE         = 4'd12
  } warp_state_e;

  // per-warp state
  warp_state_e    [NUM_WARPS-1:0] state_q;
  top_t           [NUM_WARPS-1:0] top_q;
  mask_t                          exited_q            [NUM_WARPS];
  branch_t                        branch_q            [NUM_WARPS];
  mask_t                          taken_q             [NUM_WARPS];
  count_t         [NUM_WARPS-1:0] remaining_q;
  count_t                         count_q             [NUM_WARPS];
  fetch_cmd_e                     fetch_cmd_q         [NUM_WARPS];
  pc_t                            fetch_pc_q          [NUM_WARPS];
  warp_t          [NUM_WARPS-1:0] workgroup_q;

  // stack RAM and fetch command requests
  logic           [NUM_WARPS-1:0] ram_request;
  logic           [NUM_WARPS-1:0] ram_request_write;
  stack_address_t [NUM_WARPS-1:0] ram_request_address;
  stack_word_t    [NUM_WARPS-1:0] ram_request_word;
  logic           [NUM_WARPS-1:0] ram_grant;
  logic           [NUM_WARPS-1:0] ctrl_request;
  fetch_ctrl_t    [NUM_WARPS-1:0] ctrl_payload;

  // trap records and completions
  logic           [NUM_WARPS-1:0] trap_raised;
  trap_cause_e    [NUM_WARPS-1:0] trap_cause;
  pc_t            [NUM_WARPS-1:0] trap_pc;
  logic           [NUM_WARPS-1:0] done_ready;
  logic           [NUM_WARPS-1:0] done_grant;
  logic                           done_grant_valid;
  warp_t                          done_grant_warp;

  // stack reads and barrier releases
  logic                           pop_return_valid;
  warp_t                          pop_return_warp;
  stack_word_t                    pop_return_word;
  logic           [NUM_WARPS-1:0] barrier_wait;
  logic           [NUM_WARPS-1:0] barrier_release;

  // branch record stage
  logic                           merge_valid_q;
  warp_t                          merge_warp_q;
  mask_t                          merge_taken_q;

  // issue classification, shared by all warps. The mask in the issue record is not used because
  // it equals the top mask, which cannot change while a warp issues.
  /* verilator lint_off UNUSEDSIGNAL */
  instr_t                         issue_instr;
  /* verilator lint_on UNUSEDSIGNAL */
  pc_t                            issue_top_rpc;
  depth_t                         issue_top_depth;
  pc_t                            issue_fall_pc;
  logic                           issue_is_branch;
  logic                           issue_is_illegal;
  logic                           issue_is_ctrl;
  branch_t                        issue_branch;
  logic           [          1:0] issue_pushes;
  logic           [    DEPTH_W:0] issue_grown_depth;

  // issue classification
  assign issue_instr = sched_issue_s1.instr;
  assign issue_top_rpc = top_q[sched_issue_s1.warp].rpc;
  assign issue_top_depth = top_q[sched_issue_s1.warp].depth;
  assign issue_fall_pc = issue_instr.pc + 1'b1;
  assign issue_is_ctrl = issue_instr.unit == UNIT_CTRL;
  assign issue_is_branch = issue_instr.unit == UNIT_ALU && issue_instr.branch;
  assign issue_is_illegal = !is_exec_unit(
      issue_instr.unit
  ) && !(issue_is_ctrl && issue_instr.opcode <= CTRL_BAR);

  always_comb begin
    issue_branch.pc = issue_instr.pc;
    issue_branch.target = issue_instr.target;
    issue_branch.rpc = issue_instr.rpc;
    issue_branch.same_rpc = issue_instr.rpc == issue_top_rpc;
    issue_branch.taken_at_rpc = issue_instr.target == issue_instr.rpc;
    issue_branch.fall_at_rpc = issue_fall_pc == issue_instr.rpc;
    issue_pushes = 2'(!issue_branch.taken_at_rpc) + 2'(!issue_branch.fall_at_rpc);
    issue_grown_depth = (DEPTH_W + 1)'(issue_top_depth) + (DEPTH_W + 1)'(issue_pushes) -
        (DEPTH_W + 1)'(issue_branch.same_rpc);
    issue_branch.overflow = issue_pushes != '0 && issue_grown_depth > (DEPTH_W + 1)'(STACK_DEPTH);
  end

  // branch records, at thread positions one cycle later
  gzws_reconv_merge #(
      .NUM_WARPS (NUM_WARPS),
      .WARP_WIDTH(WARP_WIDTH),
      .NUM_LANES (NUM_LANES),
      .NUM_REGS  (NUM_REGS)
  ) u_merge (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .writeback_reconv_branch_valid(writeback_reconv_branch_valid),
      .writeback_reconv_branch      (writeback_reconv_branch),
      .merge_valid                  (merge_valid_q),
      .merge_warp                   (merge_warp_q),
      .merge_taken                  (merge_taken_q)
  );

  // per-warp control
  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp
    localparam stack_address_t BaseAddress = stack_address_t'(w * STACK_DEPTH);

    warp_state_e state_d;
    logic        top_load;
    top_t        top_d;
    count_t      count_d;
    logic        exited_load;
    logic        branch_load;
    logic        taken_load;
    mask_t       taken_d;
    count_t      remaining_d;
    logic        fetch_load;
    fetch_cmd_e  fetch_cmd_d;
    pc_t         fetch_pc_d;
    logic        trap_raise;
    trap_cause_e trap_cause_d;
    logic        start;
    logic        issue;
    logic        merge;
    logic        pop_return;
    logic        ctrl_sent;
    logic        head_at_rpc;
    logic        write_reconv;
    logic        write_taken;
    logic        path_update;
    mask_t       taken_active;
    mask_t       pop_active;

    assign start = launch_warp_start_valid && launch_warp_start.warp == warp_t'(w);
    assign issue = sched_issue_valid_s1 && sched_issue_s1.warp == warp_t'(w);
    assign merge = merge_valid_q && merge_warp_q == warp_t'(w);
    assign pop_return = pop_return_valid && pop_return_warp == warp_t'(w);
    assign ctrl_sent = reconv_ibuf_ctrl_valid && reconv_ibuf_ctrl.warp == warp_t'(w);
    assign head_at_rpc = ibuf_head_valid[w] && ibuf_head_instr[w].pc == top_q[w].rpc &&
        top_q[w].depth != depth_t'(1);
    assign taken_active = taken_q[w] & top_q[w].active;
    assign pop_active = pop_return_word.mask & ~exited_q[w];
    assign write_reconv = !branch_q[w].same_rpc;
    assign write_taken = !branch_q[w].taken_at_rpc && !branch_q[w].fall_at_rpc;

    always_comb begin
      state_d = state_q[w];
      top_load = 1'b0;
      top_d = top_q[w];
      exited_load = 1'b0;
      branch_load = 1'b0;
      taken_load = 1'b0;
      taken_d = taken_q[w] | merge_taken_q;
      remaining_d = remaining_q[w] - 1'b1;
      fetch_load = 1'b0;
      fetch_cmd_d = FETCH_REDIRECT;
      fetch_pc_d = branch_q[w].target;
      trap_raise = 1'b0;
      trap_cause_d = TRAP_ILLEGAL;
      path_update = 1'b0;

      unique case (state_q[w])
        WARP_RUN: begin
          if (issue) begin
            if (issue_is_illegal) begin
              branch_load = 1'b1;
              trap_raise  = 1'b1;
            end else if (issue_is_branch) begin
              branch_load = 1'b1;
              taken_load = 1'b1;
              taken_d = '0;
              remaining_d = sched_issue_s1.count;
              state_d = WARP_BRANCH;
            end else if (issue_is_ctrl) begin
              unique case (issue_instr.opcode)
                CTRL_JMP: begin
                  fetch_load = 1'b1;
                  fetch_pc_d = issue_instr.target;
                  state_d = WARP_FETCH;
                end
                CTRL_EXIT: begin
                  exited_load = 1'b1;
                  top_load = 1'b1;
                  top_d.active = '0;
                  state_d = (top_q[w].depth == depth_t'(1)) ? WARP_STOP : WARP_POP;
                end
                CTRL_BAR: begin
                  state_d = WARP_BARRIER;
                end
                default: begin
                end
              endcase
            end
          end else if (head_at_rpc) begin
            state_d = WARP_POP;
          end
        end

        WARP_BRANCH: begin
          if (merge) begin
            taken_load = 1'b1;
            if (remaining_q[w] == count_t'(1)) begin
              state_d = WARP_RESOLVE;
            end
          end
        end

        // uniform outcomes leave the stack alone
        WARP_RESOLVE: begin
          if (taken_active == '0) begin
            state_d = WARP_RUN;
          end else if (taken_active == top_q[w].active) begin
            fetch_load = 1'b1;
            state_d = WARP_FETCH;
          end else if (branch_q[w].taken_at_rpc && branch_q[w].fall_at_rpc) begin
            state_d = WARP_RUN;
          end else if (branch_q[w].overflow) begin
            trap_raise   = 1'b1;
            trap_cause_d = TRAP_STACK_OVERFLOW;
          end else if (write_reconv) begin
            state_d = WARP_WRITE_RECONV;
          end else if (write_taken) begin
            state_d = WARP_WRITE_TAKEN;
          end else begin
            path_update = 1'b1;
          end
        end

        WARP_WRITE_RECONV: begin
          if (ram_grant[w]) begin
            if (write_taken) begin
              state_d = WARP_WRITE_TAKEN;
            end else begin
              path_update = 1'b1;
            end
          end
        end

        WARP_WRITE_TAKEN: begin
          if (ram_grant[w]) begin
            path_update = 1'b1;
          end
        end

        WARP_POP: begin
          if (ram_grant[w]) begin
            state_d = WARP_POP_WAIT;
          end
        end

        // an entry left empty by exits is popped in turn
        WARP_POP_WAIT: begin
          if (pop_return) begin
            top_load = 1'b1;
            top_d.rpc = pop_return_word.rpc;
            top_d.active = pop_active;
            top_d.depth = top_q[w].depth - 1'b1;
            if (pop_active == '0) begin
              state_d = (top_d.depth == depth_t'(1)) ? WARP_STOP : WARP_POP;
            end else if (ibuf_head_valid[w] && ibuf_head_instr[w].pc == pop_return_word.pc) begin
              state_d = WARP_RUN;
            end else begin
              fetch_load = 1'b1;
              fetch_pc_d = pop_return_word.pc;
              state_d = WARP_FETCH;
            end
          end
        end

        WARP_FETCH: begin
          if (ctrl_sent) begin
            state_d = WARP_RUN;
          end
        end

        WARP_BARRIER: begin
          if (barrier_release[w]) begin
            state_d = WARP_RUN;
          end
        end

        WARP_STOP: begin
          if (ctrl_sent) begin
            state_d = WARP_DRAIN;
          end
        end

        WARP_DRAIN: begin
          if (scoreboard_warp_drained[w]) begin
            state_d = WARP_DONE;
          end
        end

        WARP_DONE: begin
          if (done_grant[w]) begin
            state_d = WARP_IDLE;
          end
        end

        default: begin
        end
      endcase

      // divergence, the fall-through path stays on the stream
      if (path_update) begin
        top_load = 1'b1;
        top_d.rpc = branch_q[w].rpc;
        top_d.active = branch_q[w].fall_at_rpc ? taken_active : top_q[w].active & ~taken_active;
        top_d.depth = top_q[w].depth + depth_t'(write_reconv) + depth_t'(write_taken);
        if (branch_q[w].fall_at_rpc) begin
          fetch_load = 1'b1;
          state_d = WARP_FETCH;
        end else begin
          state_d = WARP_RUN;
        end
      end

      if (trap_raise) begin
        state_d = WARP_STOP;
      end

      if (start) begin
        state_d = WARP_FETCH;
        top_load = 1'b1;
        top_d.rpc = PC_NONE;
        top_d.active = launch_warp_start.mask;
        top_d.depth = depth_t'(1);
        fetch_load = 1'b1;
        fetch_cmd_d = FETCH_START;
        fetch_pc_d = launch_warp_start.pc;
      end
    end

    gzws_subwarp_count #(
        .NUM_WARPS (NUM_WARPS),
        .WARP_WIDTH(WARP_WIDTH),
        .NUM_LANES (NUM_LANES),
        .NUM_REGS  (NUM_REGS),
        .VARIANT   (VARIANT)
    ) u_count (
        .mask (top_d.active),
        .count(count_d)
    );

    // stack RAM request
    always_comb begin
      ram_request[w] = 1'b0;
      ram_request_write[w] = 1'b1;
      ram_request_address[w] = BaseAddress + stack_address_t'(top_q[w].depth) - 1'b1;
      ram_request_word[w].pc = branch_q[w].rpc;
      ram_request_word[w].rpc = top_q[w].rpc;
      ram_request_word[w].mask = top_q[w].active;
      unique case (state_q[w])
        WARP_WRITE_RECONV: begin
          ram_request[w] = 1'b1;
        end
        WARP_WRITE_TAKEN: begin
          ram_request[w] = 1'b1;
          if (!branch_q[w].same_rpc) begin
            ram_request_address[w] = BaseAddress + stack_address_t'(top_q[w].depth);
          end
          ram_request_word[w].pc   = branch_q[w].target;
          ram_request_word[w].rpc  = branch_q[w].rpc;
          ram_request_word[w].mask = taken_active;
        end
        WARP_POP: begin
          ram_request[w] = 1'b1;
          ram_request_write[w] = 1'b0;
          ram_request_address[w] = BaseAddress + stack_address_t'(top_q[w].depth) - stack_address_t'(2);
        end
        default: begin
        end
      endcase
    end

    // the warp holds its request state until the registered request is presented, so ready
    // stays low until the buffer has been flushed
    assign ctrl_request[w] = (state_q[w] == WARP_FETCH || state_q[w] == WARP_STOP) && !ctrl_sent;
    assign ctrl_payload[w].warp = warp_t'(w);
    assign ctrl_payload[w].cmd = (state_q[w] == WARP_STOP) ? FETCH_STOP : fetch_cmd_q[w];
    assign ctrl_payload[w].pc = fetch_pc_q[w];

    // trap and completion requests
    assign trap_raised[w] = trap_raise;
    assign trap_cause[w] = trap_cause_d;
    assign trap_pc[w] = branch_q[w].pc;
    assign done_ready[w] = state_q[w] == WARP_DONE;

    // control state
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[w] <= WARP_IDLE;
        top_q[w] <= '0;
        remaining_q[w] <= '0;
        count_q[w] <= '0;
        fetch_cmd_q[w] <= FETCH_START;
      end else begin
        state_q[w] <= state_d;
        if (top_load) begin
          top_q[w]   <= top_d;
          count_q[w] <= count_d;
        end
        if (taken_load) begin
          remaining_q[w] <= remaining_d;
        end
        if (fetch_load) begin
          fetch_cmd_q[w] <= fetch_cmd_d;
        end
      end
    end

    // datapath state, written before it is read after every start
    always_ff @(posedge clk) begin
      if (start) begin
        exited_q[w] <= '0;
      end else if (exited_load) begin
        exited_q[w] <= exited_q[w] | top_q[w].active;
      end
      if (branch_load) begin
        branch_q[w] <= issue_branch;
      end
      if (taken_load) begin
        taken_q[w] <= taken_d;
      end
      if (fetch_load) begin
        fetch_pc_q[w] <= fetch_pc_d;
      end
    end

    assign reconv_sched_ready[w] = state_q[w] == WARP_RUN && top_q[w].active != '0 && !head_at_rpc;
    assign reconv_sched_mask[w] = top_q[w].active;
    assign reconv_sched_count[w] = count_q[w];
    assign barrier_wait[w] = state_q[w] == WARP_BARRIER;
    assign reconv_sched_barrier_wait[w] = barrier_wait[w];
    assign reconv_sched_stopped[w] = state_q[w] == WARP_STOP || state_q[w] == WARP_DRAIN ||
        state_q[w] == WARP_DONE;
    assign reconv_warp_live[w] = state_q[w] != WARP_IDLE;
  end

  // stack RAM, one registered access per cycle
  gzws_reconv_stack #(
      .NUM_WARPS  (NUM_WARPS),
      .WARP_WIDTH (WARP_WIDTH),
      .NUM_LANES  (NUM_LANES),
      .NUM_REGS   (NUM_REGS),
      .STACK_DEPTH(STACK_DEPTH)
  ) u_stack (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .reconv_stack_request   (ram_request),
      .reconv_stack_write     (ram_request_write),
      .reconv_stack_address   (ram_request_address),
      .reconv_stack_word      (ram_request_word),
      .stack_reconv_grant     (ram_grant),
      .stack_reconv_read_valid(pop_return_valid),
      .stack_reconv_read_warp (pop_return_warp),
      .stack_reconv_read_word (pop_return_word)
  );

  // one fetch command per cycle, from a register, and the warp holds its request until it sees
  // the command, so the grant outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */
  gzws_rr_pick #(
      .NUM_REQUESTS(NUM_WARPS),
      .PAYLOAD_W   ($bits(fetch_ctrl_t))
  ) u_ctrl_pick (
      .clk            (clk),
      .rst_n          (rst_n),
      .request        (ctrl_request),
      .request_payload(ctrl_payload),
      .grant          (),
      .grant_valid    (),
      .grant_index    (),
      .pick_valid     (reconv_ibuf_ctrl_valid),
      .pick_payload   (reconv_ibuf_ctrl)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // trap records and completions
  gzws_reconv_report #(
      .NUM_WARPS (NUM_WARPS),
      .WARP_WIDTH(WARP_WIDTH),
      .NUM_LANES (NUM_LANES),
      .NUM_REGS  (NUM_REGS)
  ) u_report (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .launch_warp_start_valid       (launch_warp_start_valid),
      .launch_warp_start             (launch_warp_start),
      .reconv_report_trap            (trap_raised),
      .reconv_report_trap_cause      (trap_cause),
      .reconv_report_trap_pc         (trap_pc),
      .reconv_report_done            (done_ready),
      .report_reconv_done_grant      (done_grant),
      .report_reconv_done_grant_valid(done_grant_valid),
      .report_reconv_done_grant_warp (done_grant_warp),
      .report_reconv_workgroup       (workgroup_q),
      .done_valid                    (done_valid),
      .done                          (done),
      .reconv_csr_trap_valid         (reconv_csr_trap_valid),
      .reconv_csr_trap               (reconv_csr_trap)
  );

  gzws_reconv_barrier #(
      .NUM_WARPS (NUM_WARPS),
      .WARP_WIDTH(WARP_WIDTH),
      .NUM_LANES (NUM_LANES),
      .NUM_REGS  (NUM_REGS)
  ) u_barrier (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .launch_warp_start_valid      (launch_warp_start_valid),
      .launch_warp_start            (launch_warp_start),
      .reconv_barrier_wait          (barrier_wait),
      .reconv_barrier_workgroup     (workgroup_q),
      .scoreboard_warp_drained      (scoreboard_warp_drained),
      .reconv_barrier_complete_valid(done_grant_valid),
      .reconv_barrier_complete_warp (done_grant_warp),
      .barrier_reconv_release       (barrier_release)
  );

endmodule
