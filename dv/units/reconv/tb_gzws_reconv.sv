module tb_gzws_reconv
  import gzws_pkg::*;
  import gzws_reconv_tb_pkg::*;
  import gzws_reconv_programs_pkg::*;
#(
    `include "gzws_types.svh"
);

  // The unit's branch state, encoded as in its checkers. Verilator cannot name an enumeration
  // item through an instance of a parameterized module.
  localparam logic [3:0] WARP_STATE_BRANCH = 4'd2;

  typedef struct {
    pc_t    pc;
    longint ready;
  } fetch_entry_t;

  typedef struct {
    int         warp;
    bit         branch;
    lanes_t     lane_valid;
    lane_rows_t lane_row;
    lanes_t     taken;
    longint     ready;
  } record_t;

  typedef struct {
    int  warp;
    pc_t pc;
    int  threads;
    int  workgroup;
    int  size;
  } launch_t;

  logic                           clk;
  logic                           rst_n;
  logic           [NUM_WARPS-1:0] ibuf_head_valid;
  instr_t         [NUM_WARPS-1:0] ibuf_head_instr;
  logic                           sched_issue_valid_s1;
  issue_t                         sched_issue_s1;
  logic                           writeback_reconv_branch_valid;
  branch_record_t                 writeback_reconv_branch;
  logic           [NUM_WARPS-1:0] scoreboard_warp_drained;
  logic                           launch_warp_start_valid;
  warp_start_t                    launch_warp_start;
  logic           [NUM_WARPS-1:0] reconv_sched_ready;
  mask_t          [NUM_WARPS-1:0] reconv_sched_mask;
  count_t         [NUM_WARPS-1:0] reconv_sched_count;
  logic           [NUM_WARPS-1:0] reconv_sched_barrier_wait;
  logic           [NUM_WARPS-1:0] reconv_sched_stopped;
  logic           [NUM_WARPS-1:0] reconv_warp_live;
  logic                           reconv_ibuf_ctrl_valid;
  fetch_ctrl_t                    reconv_ibuf_ctrl;
  logic                           done_valid;
  done_t                          done;
  logic                           reconv_csr_trap_valid;
  trap_t                          reconv_csr_trap;

  gzws_reconv #(
      .NUM_WARPS  (NUM_WARPS),
      .WARP_WIDTH (WARP_WIDTH),
      .NUM_LANES  (NUM_LANES),
      .NUM_REGS   (NUM_REGS),
      .STACK_DEPTH(STACK_DEPTH),
      .VARIANT    (VARIANT)
  ) u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .ibuf_head_valid              (ibuf_head_valid),
      .ibuf_head_instr              (ibuf_head_instr),
      .sched_issue_valid_s1         (sched_issue_valid_s1),
      .sched_issue_s1               (sched_issue_s1),
      .writeback_reconv_branch_valid(writeback_reconv_branch_valid),
      .writeback_reconv_branch      (writeback_reconv_branch),
      .scoreboard_warp_drained      (scoreboard_warp_drained),
      .launch_warp_start_valid      (launch_warp_start_valid),
      .launch_warp_start            (launch_warp_start),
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

  // environment settings, per test
  int                           latency_min;
  int                           latency_max;
  int                           fetch_latency_max;
  int                           issue_percent;
  int                           cycle_limit;
  bit                           relaunch_groups;
  bit                           random_barriers;

  // environment state
  bit                           running;
  longint                       cycle;
  int                           errors;
  int                           passed;
  int                           failed;
  fetch_entry_t                 buffer                [NUM_WARPS] [$];
  bit                           fetch_running         [NUM_WARPS];
  pc_t                          fetch_pc              [NUM_WARPS];
  record_t                      records               [        $];
  int                           outstanding           [NUM_WARPS];
  warp_model                    models                [NUM_WARPS];
  warp_model                    unit_counts           [NUM_WARPS];
  bit                           busy                  [NUM_WARPS];
  bit                           stop_seen             [NUM_WARPS];
  bit                           trap_seen             [NUM_WARPS];
  int                           warp_group            [NUM_WARPS];
  int                           issues                [NUM_WARPS];
  launch_t                      launches              [        $];
  int                           group_size            [NUM_WARPS];
  int                           group_launched        [NUM_WARPS];
  int                           group_done            [NUM_WARPS];
  bit                           group_ready           [NUM_WARPS];
  bit                           eligible_q            [NUM_WARPS];
  int                           last_pick             [NUM_WARPS];
  logic         [NUM_WARPS-1:0] barrier_wait_q;
  int                           completions;
  int                           cover_pending_at_rpc;
  int                           cover_full_depth;
  int                           cover_overflow;
  int                           cover_barrier_release;
  bit                           need_pending_at_rpc;
  bit                           need_full_depth;
  bit                           need_overflow;
  bit                           need_barrier_release;
  int                           trace_warp;
  int                           round_robin;

  // presented by the environment in the current cycle
  bit                           start_presented;
  int                           start_warp;
  launch_t                      start_launch;
  bit                           issue_presented;
  bit                           record_presented;
  int                           record_warp;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void error(string message);
    errors++;
    if (errors <= 20) begin
      $display("%0t ERROR: %s", $time, message);
    end
  endfunction

  function automatic mask_t thread_mask(int threads);
    mask_t mask;
    mask = '0;
    for (int thread = 0; thread < threads; thread++) begin
      mask[thread] = 1'b1;
    end
    return mask;
  endfunction

  // sub-warps as the former cuts them
  function automatic void make_records(int warp, instr_t instr, mask_t mask);
    record_t record;
    mask_t   remaining;
    bit      is_branch;
    int      thread;
    is_branch = instr.unit == UNIT_ALU && instr.branch;
    remaining = mask;
    while (remaining != '0) begin
      record.warp = warp;
      record.branch = is_branch;
      record.lane_valid = '0;
      record.lane_row = '0;
      record.taken = '0;
      record.ready = cycle + longint'($urandom_range(latency_min, latency_max));
      if (VARIANT == VARIANT_R) begin
        for (int row = 0; row < ROWS; row++) begin
          if (record.lane_valid == '0 && remaining[row*NUM_LANES+:NUM_LANES] != '0) begin
            record.lane_valid = remaining[row*NUM_LANES+:NUM_LANES];
            for (int lane = 0; lane < NUM_LANES; lane++) begin
              record.lane_row[lane] = row_t'(row);
            end
            remaining[row*NUM_LANES+:NUM_LANES] = '0;
          end
        end
      end else begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          for (int row = 0; row < ROWS; row++) begin
            if (!record.lane_valid[lane] && remaining[row*NUM_LANES+lane]) begin
              record.lane_valid[lane] = 1'b1;
              record.lane_row[lane] = row_t'(row);
              remaining[row*NUM_LANES+lane] = 1'b0;
            end
          end
        end
      end
      if (is_branch) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (record.lane_valid[lane]) begin
            thread = int'(record.lane_row[lane]) * NUM_LANES + lane;
            if (!unit_counts[warp].iterations[instr.pc].exists(thread)) begin
              unit_counts[warp].iterations[instr.pc][thread] = 0;
            end
            record.taken[lane] = branch_condition(instr, warp, thread,
                                                  unit_counts[warp].iterations[instr.pc][thread]);
            unit_counts[warp].iterations[instr.pc][thread]++;
          end
        end
      end
      records.push_back(record);
      outstanding[warp]++;
    end
  endfunction

  function automatic void check_ctrl(int warp, fetch_cmd_e cmd, pc_t pc);
    ctrl_record_t expected;
    if (trace_warp == warp) begin
      $display("%0t warp %0d ctrl %s %0d", $time, warp, cmd.name(), pc);
    end
    while (models[warp].ctrl.size() > 0) begin
      expected = models[warp].ctrl.pop_front();
      if (expected.cmd == cmd && (cmd == FETCH_STOP || expected.pc == pc)) begin
        return;
      end
      if (!expected.optional) begin
        error($sformatf(
              "warp %0d fetch control %s pc %0d, expected %s pc %0d",
              warp,
              cmd.name(),
              pc,
              expected.cmd.name(),
              expected.pc
              ));
        return;
      end
    end
    error($sformatf("warp %0d unexpected fetch control %s pc %0d", warp, cmd.name(), pc));
  endfunction

  function automatic void check_issue(int warp, instr_t instr, mask_t mask, count_t count);
    issue_record_t expected;
    if (models[warp].trace.size() == 0) begin
      error($sformatf("warp %0d issued pc %0d beyond the end of its expected trace", warp, instr.pc
            ));
      return;
    end
    expected = models[warp].trace.pop_front();
    while (models[warp].ctrl.size() > 0 && models[warp].ctrl[0].optional &&
           models[warp].ctrl[0].issue_index <= issues[warp]) begin
      void'(models[warp].ctrl.pop_front());
    end
    if (models[warp].ctrl.size() > 0 && models[warp].ctrl[0].issue_index <= issues[warp]) begin
      error($sformatf(
            "warp %0d issued pc %0d before fetch control %s pc %0d",
            warp,
            instr.pc,
            models[warp].ctrl[0].cmd.name(),
            models[warp].ctrl[0].pc
            ));
    end
    if (trace_warp == warp) begin
      $display("%0t warp %0d issue pc %0d mask %h", $time, warp, instr.pc, mask);
    end
    if (expected.pc != instr.pc || expected.mask != mask) begin
      error($sformatf(
            "warp %0d issue %0d: pc %0d mask %h, expected pc %0d mask %h",
            warp,
            issues[warp],
            instr.pc,
            mask,
            expected.pc,
            expected.mask
            ));
    end
    if (int'(count) != expected_count(mask)) begin
      error($sformatf(
            "warp %0d pc %0d sub-warp count %0d, expected %0d",
            warp,
            instr.pc,
            count,
            expected_count(
                mask
            )
            ));
    end
    issues[warp]++;
  endfunction

  function automatic void check_done(int warp, int workgroup, bit trapped);
    if (!busy[warp]) begin
      error($sformatf("done for warp %0d, which is not running", warp));
      return;
    end
    if (models[warp].trace.size() != 0) begin
      error($sformatf(
            "warp %0d done with %0d expected issues left, next pc %0d",
            warp,
            models[warp].trace.size(),
            models[warp].trace[0].pc
            ));
    end
    foreach (models[warp].ctrl[index]) begin
      if (!models[warp].ctrl[index].optional) begin
        error($sformatf(
              "warp %0d done with fetch control %s pc %0d outstanding",
              warp,
              models[warp].ctrl[index].cmd.name(),
              models[warp].ctrl[index].pc
              ));
        break;
      end
    end
    if (trapped != models[warp].trapped || workgroup != warp_group[warp]) begin
      error($sformatf(
            "warp %0d done trapped %0d workgroup %0d, expected %0d %0d",
            warp,
            trapped,
            workgroup,
            models[warp].trapped,
            warp_group[warp]
            ));
    end
    if (!stop_seen[warp] || outstanding[warp] != 0) begin
      error($sformatf(
            "warp %0d done with stop %0d and %0d sub-warps outstanding",
            warp,
            stop_seen[warp],
            outstanding[warp]
            ));
    end
    if (models[warp].trapped && !trap_seen[warp]) begin
      error($sformatf("warp %0d done trapped without a trap report", warp));
    end
    busy[warp] = 1'b0;
    completions++;
    group_done[warp_group[warp]]++;
  endfunction

  // every warp of the group has completed, or waits drained at the barrier
  function automatic void update_group_ready();
    for (int group = 0; group < NUM_WARPS; group++) begin
      group_ready[group] = group_launched[group] == group_size[group];
    end
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      if (busy[warp] && !(reconv_sched_barrier_wait[warp] && outstanding[warp] == 0)) begin
        group_ready[warp_group[warp]] = 1'b0;
      end
    end
  endfunction

  function automatic void begin_warp(launch_t launch);
    int warp;
    warp = launch.warp;
    models[warp] = new(warp);
    models[warp].run(launch.pc, thread_mask(launch.threads), 200000);
    if (trace_warp == warp) begin
      $display("%0t warp %0d start pc %0d threads %0d", $time, warp, launch.pc, launch.threads);
      for (pc_t pc = launch.pc; code.exists(pc); pc++) begin
        $display("  %0d: unit %0d op %0d imm %0d branch %0d target %0d rpc %0d", pc - launch.pc,
                 code[pc].unit, code[pc].opcode, code[pc].imm, code[pc].branch,
                 code[pc].target - launch.pc, code[pc].rpc - launch.pc);
      end
      models[warp].dump();
    end
    if (!models[warp].finished) begin
      error($sformatf("reference run of warp %0d did not finish", warp));
    end
    unit_counts[warp] = new(warp);
    busy[warp] = 1'b1;
    stop_seen[warp] = 1'b0;
    trap_seen[warp] = 1'b0;
    issues[warp] = 0;
    warp_group[warp] = launch.workgroup;
    if (group_launched[launch.workgroup] == group_size[launch.workgroup] ||
        group_done[launch.workgroup] == group_size[launch.workgroup]) begin
      group_launched[launch.workgroup] = 0;
      group_done[launch.workgroup] = 0;
    end
    group_size[launch.workgroup] = launch.size;
    group_launched[launch.workgroup]++;
  endfunction

  task automatic step();
    int      pick;
    int      candidate;
    int      ready_index;
    bit      picked;
    record_t record;
    instr_t  instr;
    int      warp;
    bit      found;
    launch_t launch;

    // coverage of the cases the directed tests are written for
    for (int index = 0; index < NUM_WARPS; index++) begin
      if (u_dut.state_q[index] == WARP_STATE_BRANCH && ibuf_head_valid[index] &&
          ibuf_head_instr[index].pc == u_dut.top_q[index].rpc) begin
        cover_pending_at_rpc++;
      end
      if (reconv_warp_live[index] && int'(u_dut.top_q[index].depth) == STACK_DEPTH) begin
        cover_full_depth++;
      end
      if (barrier_wait_q[index] && !reconv_sched_barrier_wait[index]) begin
        cover_barrier_release++;
      end
    end
    if (reconv_csr_trap_valid && reconv_csr_trap.cause == TRAP_STACK_OVERFLOW) begin
      cover_overflow++;
    end

    // events of the cycle that just ended
    if (start_presented) begin
      begin_warp(start_launch);
    end
    if (reconv_ibuf_ctrl_valid) begin
      warp = int'(reconv_ibuf_ctrl.warp);
      check_ctrl(warp, reconv_ibuf_ctrl.cmd, reconv_ibuf_ctrl.pc);
      buffer[warp].delete();
      fetch_running[warp] = reconv_ibuf_ctrl.cmd != FETCH_STOP;
      fetch_pc[warp] = reconv_ibuf_ctrl.pc;
      if (reconv_ibuf_ctrl.cmd == FETCH_STOP) begin
        stop_seen[warp] = 1'b1;
      end
    end
    if (reconv_csr_trap_valid) begin
      warp = int'(reconv_csr_trap.warp);
      if (!models[warp].trapped || models[warp].cause != reconv_csr_trap.cause ||
          models[warp].trap_pc != reconv_csr_trap.pc || trap_seen[warp]) begin
        error($sformatf(
              "warp %0d trap %s pc %0d, expected trapped %0d %s pc %0d",
              warp,
              reconv_csr_trap.cause.name(),
              reconv_csr_trap.pc,
              models[warp].trapped,
              models[warp].cause.name(),
              models[warp].trap_pc
              ));
      end
      trap_seen[warp] = 1'b1;
    end
    if (done_valid) begin
      check_done(int'(done.warp), int'(done.workgroup), done.trapped);
    end
    if (record_presented) begin
      outstanding[record_warp]--;
    end

    // barrier release only once the whole group was in
    for (int index = 0; index < NUM_WARPS; index++) begin
      if (barrier_wait_q[index] && !reconv_sched_barrier_wait[index] && busy[index] &&
          !group_ready[warp_group[index]]) begin
        error($sformatf("warp %0d left the barrier of workgroup %0d early", index, warp_group[index]
              ));
      end
    end
    barrier_wait_q = reconv_sched_barrier_wait;

    // S1 of the instruction picked last cycle
    if (issue_presented && is_exec_unit(sched_issue_s1.instr.unit)) begin
      make_records(int'(sched_issue_s1.warp), sched_issue_s1.instr, sched_issue_s1.mask);
    end

    // unit returns, branch records one per cycle
    for (int index = records.size() - 1; index >= 0; index--) begin
      if (!records[index].branch && records[index].ready <= cycle) begin
        outstanding[records[index].warp]--;
        records.delete(index);
      end
    end
    record_presented = 1'b0;
    found = 1'b0;
    ready_index = 0;
    foreach (records[index]) begin
      if (!found && records[index].branch && records[index].ready <= cycle) begin
        found = 1'b1;
        ready_index = index;
      end
    end
    if (found && $urandom_range(0, 3) != 0) begin
      record = records[ready_index];
      records.delete(ready_index);
      record_presented = 1'b1;
      record_warp = record.warp;
      writeback_reconv_branch.warp <= warp_t'(record.warp);
      writeback_reconv_branch.lane_valid <= record.lane_valid;
      writeback_reconv_branch.lane_row <= record.lane_row;
      writeback_reconv_branch.taken <= record.taken;
    end
    writeback_reconv_branch_valid <= record_presented;

    // S0 pick from registered eligibility
    picked = 1'b0;
    pick   = 0;
    if ($urandom_range(1, 100) <= issue_percent) begin
      for (int offset = 0; offset < NUM_WARPS; offset++) begin
        candidate = (round_robin + offset) % NUM_WARPS;
        if (!picked && eligible_q[candidate]) begin
          picked = 1'b1;
          pick   = candidate;
        end
      end
    end
    issue_presented = picked;
    sched_issue_valid_s1 <= picked;
    if (picked) begin
      round_robin = (pick + 1) % NUM_WARPS;
      last_pick[pick] = int'(cycle);
      if (buffer[pick].size() == 0 || buffer[pick][0].ready > cycle) begin
        error($sformatf("warp %0d picked with an empty buffer head", pick));
        sched_issue_valid_s1 <= 1'b0;
        issue_presented = 1'b0;
      end else begin
        instr = fetch_code(buffer[pick][0].pc);
        void'(buffer[pick].pop_front());
        check_issue(pick, instr, reconv_sched_mask[pick], reconv_sched_count[pick]);
        sched_issue_s1.warp  <= warp_t'(pick);
        sched_issue_s1.instr <= instr;
        sched_issue_s1.mask  <= reconv_sched_mask[pick];
        sched_issue_s1.count <= reconv_sched_count[pick];
      end
    end

    // eligibility for the next pick
    for (int index = 0; index < NUM_WARPS; index++) begin
      eligible_q[index] = reconv_sched_ready[index] && ibuf_head_valid[index] &&
          (cycle - longint'(last_pick[index]) >= 2);
    end

    // fetch, two entries per warp
    for (int index = 0; index < NUM_WARPS; index++) begin
      if (fetch_running[index] && buffer[index].size() < IBUF_DEPTH && $urandom_range(
              0, 3
          ) != 0) begin
        buffer[index].push_back('{pc: fetch_pc[index],
                                ready: cycle + 1 + longint'($urandom_range(0, fetch_latency_max))
                                });
        fetch_pc[index]++;
      end
    end

    for (int index = 0; index < NUM_WARPS; index++) begin
      ibuf_head_valid[index] <= buffer[index].size() > 0 && buffer[index][0].ready <= cycle + 1;
      ibuf_head_instr[index] <= (buffer[index].size() > 0) ? fetch_code(buffer[index][0].pc) : '0;
      scoreboard_warp_drained[index] <= outstanding[index] == 0;
    end

    // relaunch whole groups once they are complete
    if (relaunch_groups) begin
      for (int group = 0; group < NUM_WARPS; group++) begin
        if (group_size[group] != 0 && group_done[group] == group_size[group] &&
            group_launched[group] == group_size[group] && completions < 200) begin
          for (int index = 0; index < NUM_WARPS; index++) begin
            if (warp_group[index] == group && !busy[index]) begin
              launch.warp = index;
              launch.pc = random_program(random_barriers);
              launch.threads = ($urandom_range(0, 3) == 0) ? WARP_WIDTH :
                  $urandom_range(1, WARP_WIDTH);
              launch.workgroup = group;
              launch.size = group_size[group];
              launches.push_back(launch);
            end
          end
          group_done[group] = -1;
        end
      end
    end

    // one start per cycle, into a free slot
    start_presented = 1'b0;
    if (launches.size() > 0 && !busy[launches[0].warp] && !reconv_warp_live[launches[0].warp] &&
        $urandom_range(
            0, 1
        ) != 0) begin
      start_launch = launches.pop_front();
      start_presented = 1'b1;
      launch_warp_start.warp <= warp_t'(start_launch.warp);
      launch_warp_start.pc <= start_launch.pc;
      launch_warp_start.mask <= thread_mask(start_launch.threads);
      launch_warp_start.workgroup <= warp_t'(start_launch.workgroup);
      launch_warp_start.workgroup_size <= WG_SIZE_W'(start_launch.size);
    end
    launch_warp_start_valid <= start_presented;

    update_group_ready();
  endtask

  always @(posedge clk) begin
    if (running) begin
      step();
      cycle++;
    end
  end

  task automatic reset_environment();
    running = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    completions = 0;
    round_robin = 0;
    cover_pending_at_rpc = 0;
    cover_full_depth = 0;
    cover_overflow = 0;
    cover_barrier_release = 0;
    need_pending_at_rpc = 1'b0;
    need_full_depth = 1'b0;
    need_overflow = 1'b0;
    need_barrier_release = 1'b0;
    records.delete();
    launches.delete();
    start_presented  = 1'b0;
    issue_presented  = 1'b0;
    record_presented = 1'b0;
    barrier_wait_q   = '0;
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      buffer[warp].delete();
      fetch_running[warp] = 1'b0;
      outstanding[warp] = 0;
      busy[warp] = 1'b0;
      eligible_q[warp] = 1'b0;
      last_pick[warp] = -10;
      warp_group[warp] = 0;
      group_size[warp] = 0;
      group_launched[warp] = 0;
      group_done[warp] = 0;
      group_ready[warp] = 1'b0;
      models[warp] = new(warp);
      unit_counts[warp] = new(warp);
    end
    ibuf_head_valid = '0;
    ibuf_head_instr = '0;
    sched_issue_valid_s1 = 1'b0;
    sched_issue_s1 = '0;
    writeback_reconv_branch_valid = 1'b0;
    writeback_reconv_branch = '0;
    scoreboard_warp_drained = '1;
    launch_warp_start_valid = 1'b0;
    launch_warp_start = '0;
    code.delete();
    latency_min = 2;
    latency_max = 12;
    fetch_latency_max = 2;
    issue_percent = 70;
    cycle_limit = 20000;
    relaunch_groups = 1'b0;
    random_barriers = 1'b0;
    max_nest = 4;
    program_base = 32'h0010_0000;
  endtask

  // directed cases written for 16 warps drop the slots a smaller build does not have
  function automatic void add_launch(int warp, pc_t pc, int threads, int workgroup, int size);
    launch_t launch;
    if (warp >= NUM_WARPS || workgroup >= NUM_WARPS) begin
      return;
    end
    launch.warp = warp;
    launch.pc = pc;
    launch.threads = threads;
    launch.workgroup = workgroup;
    launch.size = size;
    launches.push_back(launch);
  endfunction

  function automatic bit any_busy();
    foreach (busy[warp]) begin
      if (busy[warp]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // reset is released between edges, and the first start goes in the first cycle after it
  task automatic run_test(string name, int stop_after = 0);
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    if (launches.size() > 0) begin
      start_launch = launches.pop_front();
      start_presented = 1'b1;
      launch_warp_start_valid = 1'b1;
      launch_warp_start.warp = warp_t'(start_launch.warp);
      launch_warp_start.pc = start_launch.pc;
      launch_warp_start.mask = thread_mask(start_launch.threads);
      launch_warp_start.workgroup = warp_t'(start_launch.workgroup);
      launch_warp_start.workgroup_size = WG_SIZE_W'(start_launch.size);
    end
    running = 1'b1;
    while ((launches.size() > 0 || any_busy() || start_presented || relaunch_groups &&
            completions < 200) && cycle < longint'(cycle_limit) &&
           (stop_after == 0 || cycle < longint'(stop_after))) begin
      @(posedge clk);
    end
    if (stop_after != 0) begin
      running = 1'b0;
      #1;
      sched_issue_valid_s1 = 1'b0;
      writeback_reconv_branch_valid = 1'b0;
      launch_warp_start_valid = 1'b0;
      tally(name);
      return;
    end
    repeat (4) @(posedge clk);
    running = 1'b0;
    if (cycle >= cycle_limit) begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        if (busy[warp]) begin
          error($sformatf(
                "warp %0d hung, %0d issues, state %0d", warp, issues[warp], u_dut.state_q[warp]));
        end
      end
      error($sformatf("test stopped at the cycle limit of %0d", cycle_limit));
    end
    if (reconv_warp_live != '0 || records.size() != 0) begin
      error($sformatf(
            "live warps %h and %0d records left at the end", reconv_warp_live, records.size()));
    end
    tally(name);
  endtask

  task automatic tally(string name);
    if (need_pending_at_rpc && cover_pending_at_rpc == 0 || need_full_depth &&
        cover_full_depth == 0 || need_overflow && cover_overflow == 0 ||
        need_barrier_release && cover_barrier_release == 0) begin
      error($sformatf(
            "case not reached: pending at rpc %0d, full depth %0d, overflow %0d, %s %0d",
            cover_pending_at_rpc,
            cover_full_depth,
            cover_overflow,
            "barrier release",
            cover_barrier_release
            ));
    end
    if (errors == 0) begin
      passed++;
      $display("PASS %s (%0d cycles, %0d completions)", name, cycle, completions);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
  endtask

  initial begin
    int seeds[$];
    int saved_errors;
    passed = 0;
    failed = 0;
    if (!$value$plusargs("trace_warp=%d", trace_warp)) begin
      trace_warp = -1;
    end
    running = 1'b0;

    // nesting to the full stack depth, and one entry past it
    reset_environment();
    add_launch(0, nested_program(32'h100, STACK_DEPTH - 1), WARP_WIDTH, 0, 1);
    add_launch(1, nested_program(32'h300, STACK_DEPTH), WARP_WIDTH, 1, 1);
    add_launch(2, nested_else_program(32'h500, (STACK_DEPTH - 1) / 2, (STACK_DEPTH - 1) % 2),
               WARP_WIDTH, 2, 1);
    add_launch(3, nested_else_program(32'h700, (STACK_DEPTH - 1) / 2, (STACK_DEPTH - 1) % 2 + 1),
               WARP_WIDTH, 3, 1);
    need_full_depth = 1'b1;
    need_overflow   = 1'b1;
    run_test("stack_depth_and_overflow");

    // loop exit diverging over several iterations, branch records slow
    reset_environment();
    latency_min = 8;
    latency_max = 30;
    for (int warp = 0; warp < 4; warp++) begin
      add_launch(warp, loop_program(32'h100, 5), WARP_WIDTH - warp * 7, warp, 1);
    end
    add_launch(4, loop_program(32'h200, STACK_DEPTH + 4), WARP_WIDTH, 4, 1);
    need_pending_at_rpc = 1'b1;
    need_overflow = 1'b0;
    run_test("loop_exit_divergence");

    // uniform branches inside divergent paths
    reset_environment();
    add_launch(5, uniform_program(32'h100), WARP_WIDTH, 5, 1);
    add_launch(6, uniform_program(32'h100), WARP_WIDTH / 3, 6, 1);
    run_test("uniform_in_divergent");

    // every thread of one path exits
    reset_environment();
    add_launch(7, path_exit_program(32'h100), WARP_WIDTH, 7, 1);
    add_launch(8, path_exit_program(32'h100), WARP_WIDTH - 5, 8, 1);
    add_launch(9, path_exit_program(32'h100), WARP_WIDTH / 4, 9, 1);
    run_test("path_exit");

    // exit with long-latency sub-warps outstanding
    reset_environment();
    latency_min = 60;
    latency_max = 90;
    add_launch(10, drain_program(32'h100), WARP_WIDTH, 10, 1);
    add_launch(11, drain_program(32'h100), 1, 11, 1);
    run_test("exit_while_draining");

    // reconvergence to the base entry, then the old rpc at the head
    reset_environment();
    add_launch(4, base_rpc_program(32'h100), WARP_WIDTH, 4, 1);
    run_test("base_entry_old_rpc");

    // jumps and illegal instructions
    reset_environment();
    add_launch(12, jump_program(32'h100, 1'b1), WARP_WIDTH, 12, 1);
    add_launch(13, jump_program(32'h200, 1'b0), 9, 13, 1);
    run_test("jump_and_illegal");

    // barrier with half of the workgroup exited early, and a full one
    reset_environment();
    latency_min = 5;
    latency_max = 40;
    add_launch(0, barrier_program(32'h100, 1'b0, 1), WARP_WIDTH, 0, 4);
    add_launch(1, barrier_program(32'h200, 1'b1, 3), WARP_WIDTH, 0, 4);
    add_launch(2, barrier_program(32'h300, 1'b0, 8), WARP_WIDTH, 0, 4);
    add_launch(3, barrier_program(32'h400, 1'b1, 1), WARP_WIDTH, 0, 4);
    add_launch(8, barrier_program(32'h500, 1'b1, 2), WARP_WIDTH, 8, 3);
    add_launch(9, barrier_program(32'h600, 1'b1, 6), 5, 8, 3);
    add_launch(10, barrier_program(32'h700, 1'b1, 1), 17, 8, 3);
    need_barrier_release = 1'b1;
    run_test("barrier_half_exited");

    // relaunch of a slot after an exit and after each kind of trap
    reset_environment();
    fetch_latency_max = 6;
    add_launch(3, drain_program(32'h100), WARP_WIDTH, 3, 1);
    add_launch(3, jump_program(32'h200, 1'b1), WARP_WIDTH, 3, 1);
    add_launch(3, nested_else_program(32'h300, (STACK_DEPTH - 1) / 2, (STACK_DEPTH - 1) % 2 + 1),
               WARP_WIDTH, 3, 1);
    add_launch(3, uniform_program(32'h600), WARP_WIDTH, 3, 1);
    add_launch(3, loop_program(32'h700, 3), 40, 3, 1);
    need_overflow = 1'b1;
    run_test("relaunch");

    // random programs on fixed seeds
    seeds = '{1, 2, 3, 4, 5, 6, 7, 8};
    foreach (seeds[index]) begin
      reset_environment();
      void'($urandom(seeds[index]));
      relaunch_groups = 1'b1;
      random_barriers = 1'b1;
      latency_min = 1 + index % 3;
      latency_max = 6 + 6 * index;
      issue_percent = 40 + 8 * index;
      cycle_limit = 200000;
      for (int warp = 0; warp < NUM_WARPS;) begin
        int size;
        size = $urandom_range(1, 4);
        if (warp + size > NUM_WARPS) begin
          size = NUM_WARPS - warp;
        end
        for (int member = 0; member < size; member++) begin
          add_launch(warp + member, random_program(1'b1), ($urandom_range(0, 3
                     ) == 0) ? WARP_WIDTH : $urandom_range(1, WARP_WIDTH), warp, size);
        end
        warp += size;
      end
      run_test($sformatf("random_seed_%0d", seeds[index]));
    end

    // reset in the middle of random traffic, outputs low while it is held
    reset_environment();
    void'($urandom(99));
    relaunch_groups = 1'b1;
    random_barriers = 1'b1;
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      add_launch(warp, random_program(1'b0), WARP_WIDTH, warp, 1);
    end
    run_test("traffic_before_reset", 3000);
    errors = 0;
    @(posedge clk);
    #3;
    rst_n = 1'b0;
    #1;
    if (reconv_sched_ready != '0 || reconv_warp_live != '0 || reconv_sched_barrier_wait != '0 ||
        reconv_sched_stopped != '0 || reconv_ibuf_ctrl_valid || done_valid ||
        reconv_csr_trap_valid) begin
      error("outputs not low in reset");
    end
    repeat (2) @(posedge clk);
    #1;
    if (reconv_sched_ready != '0 || reconv_warp_live != '0 || reconv_ibuf_ctrl_valid ||
        done_valid || reconv_csr_trap_valid) begin
      error("outputs not low in reset");
    end
    saved_errors = errors;
    reset_environment();
    errors = saved_errors;
    add_launch(0, uniform_program(32'h100), WARP_WIDTH, 0, 1);
    add_launch(5, loop_program(32'h200, 4), WARP_WIDTH, 5, 1);
    add_launch(15, nested_program(32'h300, STACK_DEPTH), WARP_WIDTH, 15, 1);
    run_test("reset_under_traffic");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "reconvergence unit testbench failed");
    end
    $finish;
  end

endmodule
