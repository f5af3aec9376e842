module tb_gzws_scoreboard
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS = BUILD_R.num_warps,
    parameter int WARP_WIDTH = BUILD_R.warp_width,
    parameter int NUM_LANES = BUILD_R.num_lanes,
    parameter int NUM_COLLECTORS = BUILD_R.num_collectors,
    parameter int NUM_REGS = BUILD_R.num_regs,
    localparam int OPERAND_READS = NUM_COLLECTORS * NUM_SOURCES,
    `include "gzws_types.svh"
);

  // helpers take int arguments and use their low bits, and the bound checker samples rst_n
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off SYNCASYNCNET */

  localparam int RANDOM_CYCLES = 4000;
  localparam int MAX_RECORDS_PER_WARP = 24;

  logic                              clk;
  logic                              rst_n;
  logic         [     NUM_WARPS-1:0] ibuf_head_valid;
  instr_t       [     NUM_WARPS-1:0] ibuf_head_instr;
  logic                              sched_issue_valid_s1;
  issue_t                            sched_issue_s1;
  source_read_t [  FORMER_READS-1:0] former_scoreboard_reads;
  source_read_t [ OPERAND_READS-1:0] operand_scoreboard_reads;
  logic         [NUM_EXEC_UNITS-1:0] writeback_scoreboard_taken_valid;
  warp_t        [NUM_EXEC_UNITS-1:0] writeback_scoreboard_taken_warp;
  logic         [NUM_EXEC_UNITS-1:0] writeback_scoreboard_release_valid;
  release_t     [NUM_EXEC_UNITS-1:0] writeback_scoreboard_release;
  logic                              launch_warp_start_valid;
  warp_start_t                       launch_warp_start;
  logic         [     NUM_WARPS-1:0] scoreboard_sched_pass;
  logic         [     NUM_WARPS-1:0] scoreboard_sched_long_wait;
  logic         [     NUM_WARPS-1:0] scoreboard_warp_drained;
  logic         [     NUM_WARPS-1:0] scoreboard_writeback_owed;

  gzws_scoreboard #(
      .NUM_WARPS     (NUM_WARPS),
      .WARP_WIDTH    (WARP_WIDTH),
      .NUM_LANES     (NUM_LANES),
      .NUM_COLLECTORS(NUM_COLLECTORS),
      .NUM_REGS      (NUM_REGS)
  ) u_dut (
      .clk                               (clk),
      .rst_n                             (rst_n),
      .ibuf_head_valid                   (ibuf_head_valid),
      .ibuf_head_instr                   (ibuf_head_instr),
      .sched_issue_valid_s1              (sched_issue_valid_s1),
      .sched_issue_s1                    (sched_issue_s1),
      .former_scoreboard_reads           (former_scoreboard_reads),
      .operand_scoreboard_reads          (operand_scoreboard_reads),
      .writeback_scoreboard_taken_valid  (writeback_scoreboard_taken_valid),
      .writeback_scoreboard_taken_warp   (writeback_scoreboard_taken_warp),
      .writeback_scoreboard_release_valid(writeback_scoreboard_release_valid),
      .writeback_scoreboard_release      (writeback_scoreboard_release),
      .launch_warp_start_valid           (launch_warp_start_valid),
      .launch_warp_start                 (launch_warp_start),
      .scoreboard_sched_pass             (scoreboard_sched_pass),
      .scoreboard_sched_long_wait        (scoreboard_sched_long_wait),
      .scoreboard_warp_drained           (scoreboard_warp_drained),
      .scoreboard_writeback_owed         (scoreboard_writeback_owed)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // reference model
  typedef struct {
    int warp;
    int register_index;
    bit write;
    bit taken;
  } record_s;

  int      model_count      [NUM_WARPS] [NUM_REGS];
  bit      model_long       [NUM_WARPS] [NUM_REGS];
  int      model_outstanding[NUM_WARPS];
  int      model_owed       [NUM_WARPS];
  record_s records          [        $];

  bit      checking;
  int      checks_passed;
  int      checks_failed;
  string   test_name;

  function automatic bit is_exec(unit_e unit);
    return unit == UNIT_ALU || unit == UNIT_MUL || unit == UNIT_SFU || unit == UNIT_LSU;
  endfunction

  function automatic void model_reset();
    foreach (model_count[warp, register_index]) begin
      model_count[warp][register_index] = 0;
      model_long[warp][register_index]  = 1'b0;
    end
    foreach (model_outstanding[warp]) model_outstanding[warp] = 0;
    foreach (model_owed[warp]) model_owed[warp] = 0;
    records.delete();
  endfunction

  function automatic bit expected_pass(int warp);
    instr_t head;
    bit     blocked;
    head = ibuf_head_instr[warp];
    if (!is_exec(head.unit)) return 1'b1;
    blocked = 1'b0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (head.src_valid[source] && model_count[warp][head.src_reg[source]] != 0) blocked = 1'b1;
    end
    if (head.dst_valid) begin
      if (model_count[warp][head.dst_reg] != 0) blocked = 1'b1;
      foreach (former_scoreboard_reads[read]) begin
        if (former_scoreboard_reads[read].valid && int'(former_scoreboard_reads[read].warp) == warp &&
            former_scoreboard_reads[read].register_index == head.dst_reg)
          blocked = 1'b1;
      end
      foreach (operand_scoreboard_reads[read]) begin
        if (operand_scoreboard_reads[read].valid &&
            int'(operand_scoreboard_reads[read].warp) == warp &&
            operand_scoreboard_reads[read].register_index == head.dst_reg)
          blocked = 1'b1;
      end
    end
    return !blocked;
  endfunction

  function automatic bit expected_long_wait(int warp);
    instr_t head;
    bit     long_wait;
    head = ibuf_head_instr[warp];
    if (!ibuf_head_valid[warp] || !is_exec(head.unit)) return 1'b0;
    long_wait = 1'b0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (head.src_valid[source] && model_long[warp][head.src_reg[source]]) long_wait = 1'b1;
    end
    if (head.dst_valid && model_long[warp][head.dst_reg]) long_wait = 1'b1;
    return long_wait;
  endfunction

  // updates the model with the inputs of the cycle that ends at this edge
  function automatic void model_update();
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      if (writeback_scoreboard_taken_valid[unit]) begin
        model_owed[writeback_scoreboard_taken_warp[unit]]--;
      end
      if (writeback_scoreboard_release_valid[unit]) begin
        release_t record;
        record = writeback_scoreboard_release[unit];
        model_outstanding[record.warp]--;
        if (record.write) begin
          model_count[record.warp][record.register_index]--;
          if (model_count[record.warp][record.register_index] == 0) begin
            model_long[record.warp][record.register_index] = 1'b0;
          end
        end
      end
    end
    if (sched_issue_valid_s1 && is_exec(sched_issue_s1.instr.unit)) begin
      int warp;
      warp = int'(sched_issue_s1.warp);
      model_outstanding[warp] += int'(sched_issue_s1.count);
      model_owed[warp] += int'(sched_issue_s1.count);
      if (sched_issue_s1.instr.dst_valid) begin
        model_count[warp][sched_issue_s1.instr.dst_reg] = int'(sched_issue_s1.count);
        model_long[warp][sched_issue_s1.instr.dst_reg]  = sched_issue_s1.instr.unit == UNIT_LSU;
      end
      for (int index = 0; index < int'(sched_issue_s1.count); index++) begin
        records.push_back('{warp, int'(sched_issue_s1.instr.dst_reg),
                          sched_issue_s1.instr.dst_valid, 1'b0});
      end
    end
    if (launch_warp_start_valid) begin
      int warp;
      warp = int'(launch_warp_start.warp);
      for (int register_index = 0; register_index < NUM_REGS; register_index++) begin
        model_count[warp][register_index] = 0;
        model_long[warp][register_index]  = 1'b0;
      end
      model_outstanding[warp] = 0;
      model_owed[warp] = 0;
    end
  endfunction

  // checks
  task automatic expect_true(bit condition, string what);
    if (condition) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (checks_failed <= 20) $display("%0t %s: %s", $time, test_name, what);
    end
  endtask

  task automatic check_outputs();
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      if (ibuf_head_valid[warp]) begin
        expect_true(scoreboard_sched_pass[warp] == expected_pass(warp), $sformatf(
                    "pass of warp %0d is %0b", warp, scoreboard_sched_pass[warp]));
      end
      expect_true(scoreboard_sched_long_wait[warp] == expected_long_wait(warp), $sformatf(
                  "long wait of warp %0d is %0b", warp, scoreboard_sched_long_wait[warp]));
      expect_true(scoreboard_warp_drained[warp] == (model_outstanding[warp] == 0), $sformatf(
                  "drained of warp %0d is %0b", warp, scoreboard_warp_drained[warp]));
      expect_true(scoreboard_writeback_owed[warp] == (model_owed[warp] != 0), $sformatf(
                  "owed of warp %0d is %0b", warp, scoreboard_writeback_owed[warp]));
    end
  endtask

  // the model is compared at every falling edge and advanced at every rising edge
  always @(negedge clk) begin
    if (rst_n && checking) check_outputs();
  end

  always @(posedge clk) begin
    if (rst_n) model_update();
  end

  task automatic cycle();
    @(posedge clk);
    #1;
    sched_issue_valid_s1 = 1'b0;
    writeback_scoreboard_taken_valid = '0;
    writeback_scoreboard_release_valid = '0;
    launch_warp_start_valid = 1'b0;
  endtask

  // stimulus helpers
  function automatic instr_t make_instr(unit_e unit, logic [NUM_SOURCES-1:0] src_valid, int src0,
                                        int src1, int src2, logic dst_valid, int dst);
    instr_t instr;
    instr = '0;
    instr.pc = PC_W'($urandom);
    instr.unit = unit;
    instr.opcode = OPCODE_W'($urandom);
    instr.src_valid = src_valid;
    instr.src_reg[0] = reg_t'(src0);
    instr.src_reg[1] = reg_t'(src1);
    instr.src_reg[2] = reg_t'(src2);
    instr.dst_valid = dst_valid;
    instr.dst_reg = reg_t'(dst);
    return instr;
  endfunction

  task automatic set_head(int warp, instr_t instr);
    ibuf_head_valid[warp] = 1'b1;
    ibuf_head_instr[warp] = instr;
  endtask

  task automatic issue(int warp, instr_t instr, int count);
    sched_issue_valid_s1 = 1'b1;
    sched_issue_s1.warp  = warp_t'(warp);
    sched_issue_s1.instr = instr;
    sched_issue_s1.mask  = {$urandom, $urandom};
    sched_issue_s1.count = count_t'(count);
  endtask

  task automatic take_on(int unit, int warp);
    writeback_scoreboard_taken_valid[unit] = 1'b1;
    writeback_scoreboard_taken_warp[unit]  = warp_t'(warp);
  endtask

  task automatic retire_on(int unit, int warp, int register_index, bit write);
    writeback_scoreboard_release_valid[unit] = 1'b1;
    writeback_scoreboard_release[unit].warp = warp_t'(warp);
    writeback_scoreboard_release[unit].register_index = reg_t'(register_index);
    writeback_scoreboard_release[unit].write = write;
  endtask

  // a record taken and retired in the same cycle
  task automatic release_on(int unit, int warp, int register_index, bit write);
    take_on(unit, warp);
    retire_on(unit, warp, register_index, write);
  endtask

  task automatic launch(int warp);
    launch_warp_start_valid = 1'b1;
    launch_warp_start.warp = warp_t'(warp);
    launch_warp_start.pc = PC_W'($urandom);
    launch_warp_start.mask = {$urandom, $urandom};
    launch_warp_start.workgroup = warp_t'($urandom);
    launch_warp_start.workgroup_size = '1;
  endtask

  task automatic clear_inputs();
    ibuf_head_valid = '0;
    ibuf_head_instr = '0;
    sched_issue_valid_s1 = 1'b0;
    sched_issue_s1 = '0;
    former_scoreboard_reads = '0;
    operand_scoreboard_reads = '0;
    writeback_scoreboard_taken_valid = '0;
    writeback_scoreboard_taken_warp = '0;
    writeback_scoreboard_release_valid = '0;
    writeback_scoreboard_release = '0;
    launch_warp_start_valid = 1'b0;
    launch_warp_start = '0;
  endtask

  task automatic apply_reset();
    clear_inputs();
    rst_n = 1'b0;
    model_reset();
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // returns every record of a warp and register, one per cycle
  task automatic drain_register(int warp, int register_index, int count);
    for (int index = 0; index < count; index++) begin
      release_on(index % NUM_EXEC_UNITS, warp, register_index, 1'b1);
      cycle();
    end
  endtask

  task automatic drop_records(int warp);
    for (int index = records.size() - 1; index >= 0; index--) begin
      if (records[index].warp == warp) records.delete(index);
    end
  endtask

  // directed tests
  task automatic test_raw();
    apply_reset();
    issue(3, make_instr(UNIT_ALU, 3'b000, 0, 0, 0, 1'b1, 5), ROWS);
    cycle();
    set_head(3, make_instr(UNIT_ALU, 3'b010, 1, 5, 2, 1'b1, 6));
    cycle();
    expect_true(!scoreboard_sched_pass[3], "read of a pending register passes");
    set_head(4, make_instr(UNIT_ALU, 3'b010, 1, 5, 2, 1'b1, 6));
    cycle();
    expect_true(scoreboard_sched_pass[4], "other warp blocked by a pending register");
    drain_register(3, 5, ROWS - 1);
    expect_true(!scoreboard_sched_pass[3], "read passes with one sub-warp left");
    drain_register(3, 5, 1);
    #2;
    expect_true(scoreboard_sched_pass[3], "read blocked after the last release");
    cycle();
  endtask

  task automatic test_waw();
    apply_reset();
    issue(1, make_instr(UNIT_MUL, 3'b011, 2, 3, 0, 1'b1, 9), 2);
    cycle();
    set_head(1, make_instr(UNIT_SFU, 3'b001, 4, 0, 0, 1'b1, 9));
    #2;
    expect_true(!scoreboard_sched_pass[1], "write of a pending register passes");
    cycle();
    set_head(1, make_instr(UNIT_SFU, 3'b001, 4, 0, 0, 1'b0, 9));
    #2;
    expect_true(scoreboard_sched_pass[1], "invalid destination blocks");
    cycle();
    set_head(1, make_instr(UNIT_SFU, 3'b001, 4, 0, 0, 1'b1, 10));
    cycle();
    drain_register(1, 9, 2);
    set_head(1, make_instr(UNIT_SFU, 3'b001, 4, 0, 0, 1'b1, 9));
    #2;
    expect_true(scoreboard_sched_pass[1], "write blocked after drain");
    cycle();
  endtask

  task automatic test_war();
    apply_reset();
    set_head(3, make_instr(UNIT_ALU, 3'b001, 9, 0, 0, 1'b1, 7));
    former_scoreboard_reads[FORMER_READS-1] = '{
        valid: 1'b1,
        warp: warp_t'(3),
        register_index: reg_t'(7)
    };
    #2;
    expect_true(!scoreboard_sched_pass[3], "write of an unread former source passes");
    cycle();
    former_scoreboard_reads[FORMER_READS-1].valid = 1'b0;
    #2;
    expect_true(scoreboard_sched_pass[3], "invalid read entry blocks");
    cycle();
    former_scoreboard_reads[0] = '{valid: 1'b1, warp: warp_t'(4), register_index: reg_t'(7)};
    #2;
    expect_true(scoreboard_sched_pass[3], "read of another warp blocks");
    cycle();
    former_scoreboard_reads = '0;
    operand_scoreboard_reads[OPERAND_READS-1] = '{
        valid: 1'b1,
        warp: warp_t'(3),
        register_index: reg_t'(7)
    };
    #2;
    expect_true(!scoreboard_sched_pass[3], "write of an unread collector source passes");
    cycle();
    set_head(3, make_instr(UNIT_ALU, 3'b001, 7, 0, 0, 1'b1, 8));
    #2;
    expect_true(scoreboard_sched_pass[3], "read after read blocks");
    cycle();
    set_head(3, make_instr(UNIT_LSU, 3'b011, 1, 2, 0, 1'b0, 7));
    #2;
    expect_true(scoreboard_sched_pass[3], "store without destination blocks on WAR");
    cycle();
    operand_scoreboard_reads = '0;
    cycle();
  endtask

  task automatic test_release_same_cycle();
    apply_reset();
    issue(6, make_instr(UNIT_ALU, 3'b000, 0, 0, 0, 1'b1, 12), 2);
    cycle();
    release_on(2, 6, 12, 1'b1);
    cycle();

    // the head arrives together with the last release
    set_head(6, make_instr(UNIT_ALU, 3'b100, 0, 0, 12, 1'b1, 13));
    release_on(0, 6, 12, 1'b1);
    #2;
    expect_true(!scoreboard_sched_pass[6], "release bypassed into the same cycle");
    cycle();
    #2;
    expect_true(scoreboard_sched_pass[6], "read blocked one cycle after the release");
    cycle();
  endtask

  task automatic test_outstanding();
    apply_reset();
    issue(0, make_instr(UNIT_ALU, 3'b000, 0, 0, 0, 1'b1, 1), 4);
    cycle();
    issue(0, make_instr(UNIT_LSU, 3'b011, 2, 3, 0, 1'b0, 0), 3);
    cycle();
    expect_true(!scoreboard_warp_drained[0], "warp drained with work outstanding");
    release_on(0, 0, 1, 1'b1);
    release_on(1, 0, 0, 1'b0);
    release_on(2, 0, 0, 1'b0);
    release_on(3, 0, 0, 1'b0);
    cycle();
    release_on(3, 0, 1, 1'b1);
    issue(0, make_instr(UNIT_MUL, 3'b000, 0, 0, 0, 1'b1, 2), 1);
    cycle();
    release_on(0, 0, 1, 1'b1);
    release_on(1, 0, 2, 1'b1);
    cycle();
    expect_true(!scoreboard_warp_drained[0], "warp drained with one sub-warp outstanding");
    release_on(2, 0, 1, 1'b1);
    cycle();
    #2;
    expect_true(scoreboard_warp_drained[0], "warp not drained after the last record");
    cycle();
  endtask

  task automatic test_long_wait();
    apply_reset();
    issue(2, make_instr(UNIT_LSU, 3'b001, 3, 0, 0, 1'b1, 7), 2);
    cycle();
    issue(2, make_instr(UNIT_ALU, 3'b001, 3, 0, 0, 1'b1, 8), 2);
    set_head(2, make_instr(UNIT_ALU, 3'b001, 7, 0, 0, 1'b1, 11));
    #2;
    expect_true(scoreboard_sched_long_wait[2], "load result wait not flagged");
    cycle();
    set_head(2, make_instr(UNIT_ALU, 3'b001, 8, 0, 0, 1'b1, 11));
    #2;
    expect_true(!scoreboard_sched_long_wait[2] && !scoreboard_sched_pass[2],
                "ALU result wait flagged as long");
    cycle();
    set_head(2, make_instr(UNIT_CTRL, 3'b001, 7, 0, 0, 1'b1, 7));
    #2;
    expect_true(!scoreboard_sched_long_wait[2] && scoreboard_sched_pass[2], "control head blocked");
    cycle();
    set_head(2, make_instr(unit_e'(3'd5), 3'b001, 7, 0, 0, 1'b1, 7));
    #2;
    expect_true(!scoreboard_sched_long_wait[2] && scoreboard_sched_pass[2],
                "illegal unit head blocked");
    cycle();
    set_head(2, make_instr(UNIT_SFU, 3'b000, 0, 0, 0, 1'b1, 7));
    drain_register(2, 7, 2);
    #2;
    expect_true(!scoreboard_sched_long_wait[2] && scoreboard_sched_pass[2],
                "long flag kept after drain");
    drain_register(2, 8, 2);
    cycle();
  endtask

  task automatic test_launch_clear();
    apply_reset();
    issue(5, make_instr(UNIT_LSU, 3'b000, 0, 0, 0, 1'b1, 20), 3);
    cycle();
    issue(9, make_instr(UNIT_ALU, 3'b000, 0, 0, 0, 1'b1, 21), 1);
    cycle();
    release_on(1, 9, 21, 1'b1);
    cycle();

    // a launch of an idle warp leaves the others alone
    launch(9);
    set_head(5, make_instr(UNIT_ALU, 3'b001, 20, 0, 0, 1'b1, 22));
    set_head(9, make_instr(UNIT_ALU, 3'b001, 21, 0, 0, 1'b1, 20));
    cycle();
    expect_true(!scoreboard_sched_pass[5] && scoreboard_sched_long_wait[5],
                "launch of another warp cleared a count");
    expect_true(scoreboard_sched_pass[9] && scoreboard_warp_drained[9], "launched warp not clear");
    drain_register(5, 20, 3);
    launch(5);
    cycle();
    #2;
    expect_true(scoreboard_sched_pass[5] && scoreboard_warp_drained[5],
                "relaunched warp not clear");
    issue(5, make_instr(UNIT_ALU, 3'b000, 0, 0, 0, 1'b1, 22), 2);
    cycle();
    expect_true(!scoreboard_sched_pass[5] && !scoreboard_warp_drained[5],
                "issue after launch not recorded");
    drain_register(5, 22, 2);
    cycle();
  endtask

  // records are owed from issue until taken, while the warp drains only at retirement
  task automatic test_owed();
    apply_reset();
    issue(7, make_instr(UNIT_ALU, 3'b000, 0, 0, 0, 1'b1, 8), 3);
    cycle();
    expect_true(scoreboard_writeback_owed[7] && !scoreboard_warp_drained[7],
                "issue not counted as owed");
    take_on(0, 7);
    take_on(2, 7);
    cycle();
    expect_true(scoreboard_writeback_owed[7], "owed cleared with one record still to come");
    take_on(1, 7);
    issue(11, make_instr(UNIT_MUL, 3'b000, 0, 0, 0, 1'b1, 8), 1);
    cycle();
    #2;
    expect_true(!scoreboard_writeback_owed[7] && !scoreboard_warp_drained[7],
                "owed kept after the last take, or drained before retirement");
    expect_true(scoreboard_writeback_owed[11], "issue of another warp not owed");

    // two records of one register retire in consecutive cycles
    retire_on(0, 7, 8, 1'b1);
    take_on(1, 11);
    cycle();
    retire_on(0, 7, 8, 1'b1);
    cycle();
    set_head(7, make_instr(UNIT_ALU, 3'b001, 8, 0, 0, 1'b1, 9));
    #2;
    expect_true(!scoreboard_sched_pass[7], "read passes with one record to retire");
    retire_on(0, 7, 8, 1'b1);
    retire_on(1, 11, 8, 1'b1);
    cycle();
    #2;
    expect_true(
        scoreboard_sched_pass[7] && scoreboard_warp_drained[7] && scoreboard_warp_drained[11],
        "warps not drained after retirement");
    cycle();
  endtask

  // random traffic against the model
  function automatic int random_register();
    return ($urandom_range(3) == 0) ? int'($urandom_range(NUM_REGS - 1)) : int'($urandom_range(7));
  endfunction

  function automatic unit_e random_unit();
    int pick;
    pick = $urandom_range(15);
    if (pick < 5) return UNIT_ALU;
    if (pick < 7) return UNIT_MUL;
    if (pick < 9) return UNIT_SFU;
    if (pick < 13) return UNIT_LSU;
    if (pick < 15) return UNIT_CTRL;
    return unit_e'(3'($urandom_range(7, 5)));
  endfunction

  function automatic instr_t random_instr();
    return make_instr(
        random_unit(),
        3'($urandom),
        random_register(),
        random_register(),
        random_register(),
        1'($urandom),
        random_register()
    );
  endfunction

  function automatic int warp_records(int warp);
    int total;
    total = 0;
    foreach (records[index]) if (records[index].warp == warp) total++;
    return total;
  endfunction

  task automatic random_cycle(int release_percent);
    int launched;
    launched = -1;

    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      ibuf_head_valid[warp] = $urandom_range(99) < 70;
      if ($urandom_range(3) == 0) ibuf_head_instr[warp] = random_instr();
    end
    foreach (former_scoreboard_reads[read]) begin
      former_scoreboard_reads[read] = '{
          valid: $urandom_range(4) == 0,
          warp: warp_t'($urandom),
          register_index: reg_t'(random_register())
      };
    end
    foreach (operand_scoreboard_reads[read]) begin
      operand_scoreboard_reads[read] = '{
          valid: $urandom_range(4) == 0,
          warp: warp_t'($urandom),
          register_index: reg_t'(random_register())
      };
    end

    // launch only into an idle slot
    if ($urandom_range(19) == 0) begin
      int warp;
      warp = $urandom_range(NUM_WARPS - 1);
      if (model_outstanding[warp] == 0) begin
        launch(warp);
        launched = warp;
      end
    end

    // issue only onto a free destination
    if ($urandom_range(1) == 0) begin
      int     warp;
      instr_t instr;
      warp  = $urandom_range(NUM_WARPS - 1);
      instr = random_instr();
      if (instr.dst_valid && model_count[warp][instr.dst_reg] != 0) instr.dst_valid = 1'b0;
      if (warp != launched && warp_records(warp) + ROWS <= MAX_RECORDS_PER_WARP) begin
        issue(warp, instr, $urandom_range(ROWS, 1));
      end
    end

    // retire records taken in earlier cycles, one write per register and cycle
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      if (records.size() != 0 && $urandom_range(99) < release_percent) begin
        int index;
        bit clash;
        index = $urandom_range(records.size() - 1);
        clash = !records[index].taken;
        for (int other = 0; other < unit; other++) begin
          if (writeback_scoreboard_release_valid[other] && records[index].write &&
              writeback_scoreboard_release[other].write &&
              int'(writeback_scoreboard_release[other].warp) == records[index].warp &&
              int'(writeback_scoreboard_release[other].register_index) == records[index].register_index)
            clash = 1'b1;
        end
        if (!clash) begin
          retire_on(unit, records[index].warp, records[index].register_index, records[index].write);
          records.delete(index);
        end
      end
    end

    // take records not yet taken
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      if (records.size() != 0 && $urandom_range(99) < release_percent) begin
        int index;
        index = $urandom_range(records.size() - 1);
        if (!records[index].taken) begin
          take_on(unit, records[index].warp);
          records[index].taken = 1'b1;
        end
      end
    end
    cycle();
  endtask

  task automatic test_random(int seed);
    void'($urandom(seed));
    apply_reset();
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      random_cycle((index / 500) % 2 == 0 ? 30 : 60);
    end
    clear_inputs();
    while (records.size() != 0) random_cycle(100);
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      expect_true(scoreboard_warp_drained[warp], $sformatf("warp %0d not drained at the end", warp
                  ));
    end
  endtask

  // reset in the middle of traffic, then an issue in the first cycle after it
  task automatic test_reset_traffic();
    void'($urandom(77));
    apply_reset();
    repeat (300) random_cycle(40);
    #2;
    rst_n = 1'b0;
    clear_inputs();
    model_reset();
    @(posedge clk);
    #1;
    expect_true(scoreboard_warp_drained == '1, "outstanding counts survive reset");
    rst_n = 1'b1;
    set_head(0, make_instr(UNIT_ALU, 3'b111, 0, 1, 2, 1'b1, 3));
    issue(0, make_instr(UNIT_ALU, 3'b000, 0, 0, 0, 1'b1, 4), 1);
    #2;
    expect_true(scoreboard_sched_pass[0], "pending count survives reset");
    cycle();
    set_head(0, make_instr(UNIT_ALU, 3'b001, 4, 0, 0, 1'b1, 5));
    #2;
    expect_true(!scoreboard_sched_pass[0] && !scoreboard_warp_drained[0],
                "issue in the first cycle after reset lost");
    cycle();
    drain_register(0, 4, 1);
    drop_records(0);
    repeat (200) random_cycle(40);
    clear_inputs();
    while (records.size() != 0) random_cycle(100);
  endtask

  // test selection
  int    tests_passed;
  int    tests_failed;
  string selected_test;

  function automatic bit wanted(string name);
    return selected_test == "" || selected_test == name;
  endfunction

  task automatic begin_test(string name);
    test_name = name;
    checks_passed = 0;
    checks_failed = 0;
  endtask

  task automatic end_test();
    if (checks_failed == 0 && checks_passed != 0) begin
      tests_passed++;
    end else begin
      tests_failed++;
    end
    $display("%s: %0d checks, %0d mismatches", test_name, checks_passed + checks_failed,
             checks_failed);
  endtask

  initial begin
    tests_passed = 0;
    tests_failed = 0;
    checking = 1'b1;
    rst_n = 1'b0;
    clear_inputs();
    if (!$value$plusargs("TEST=%s", selected_test)) selected_test = "";

    if (wanted("raw")) begin
      begin_test("raw");
      test_raw();
      end_test();
    end
    if (wanted("waw")) begin
      begin_test("waw");
      test_waw();
      end_test();
    end
    if (wanted("war")) begin
      begin_test("war");
      test_war();
      end_test();
    end
    if (wanted("release_same_cycle")) begin
      begin_test("release_same_cycle");
      test_release_same_cycle();
      end_test();
    end
    if (wanted("outstanding")) begin
      begin_test("outstanding");
      test_outstanding();
      end_test();
    end
    if (wanted("owed")) begin
      begin_test("owed");
      test_owed();
      end_test();
    end
    if (wanted("long_wait")) begin
      begin_test("long_wait");
      test_long_wait();
      end_test();
    end
    if (wanted("launch_clear")) begin
      begin_test("launch_clear");
      test_launch_clear();
      end_test();
    end
    if (wanted("reset_traffic")) begin
      begin_test("reset_traffic");
      test_reset_traffic();
      end_test();
    end
    for (int seed = 1; seed <= 3; seed++) begin
      if (wanted($sformatf("random_%0d", seed))) begin
        begin_test($sformatf("random_%0d", seed));
        test_random(seed);
        end_test();
      end
    end

    // an unknown test name fails
    if (tests_passed + tests_failed == 0) tests_failed = 1;
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1);
    $finish;
  end

  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
