module tb_gzws_lsu_coalesce
  import gzws_pkg::*;
  import gzws_lsu_pkg::*;
#(
    parameter int NUM_WARPS = BUILD_R.num_warps,
    parameter int WARP_WIDTH = BUILD_R.warp_width,
    parameter int NUM_LANES = BUILD_R.num_lanes,
    parameter int NUM_REGS = BUILD_R.num_regs,
    parameter int L1_SETS = 64,
    parameter int L1_WAYS = 4,
    parameter int NUM_MSHRS = 32,
    parameter int MSHR_TARGETS = 8,
    parameter int NUM_SLOTS = 64,
    `include "gzws_types.svh",
    `include "gzws_lsu_types.svh"
);

  // helpers take int arguments and use their low bits, and the bound checkers sample rst_n
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off SYNCASYNCNET */

  localparam int RANDOM_CYCLES = 5000;
  localparam int STREAM_LENGTH = 300;
  localparam int LINE_BYTES = 4 * NUM_LANES;

  logic          clk;
  logic          rst_n;
  logic          dispatch_valid;
  logic          dispatch_ready;
  dispatch_t     dispatch_subwarp;
  logic          csr_addr_hold;
  logic          addr_gather_alloc_valid_a;
  slot_t         addr_gather_alloc_slot_a;
  slot_entry_t   addr_gather_alloc_entry_a;
  logic          addr_gather_offsets_valid_b;
  slot_t         addr_gather_offsets_slot_b;
  lane_offsets_t addr_gather_offsets_b;
  logic          addr_coalesce_valid_b;
  lsu_subwarp_t  addr_coalesce_subwarp_b;
  logic          coalesce_addr_ready_b;
  logic          gather_addr_free_valid;
  slot_t         gather_addr_free_slot;
  logic          addr_csr_accept_valid;
  lsu_op_e       addr_csr_accept_op;
  logic          addr_csr_busy;
  logic          coalesce_tags_valid_c;
  access_t       coalesce_tags_access_c;
  logic          tags_coalesce_ready;
  logic          coalesce_gather_done_valid_c;
  slot_t         coalesce_gather_done_slot_c;
  logic          coalesce_csr_illegal;

  // the address stage feeds the coalescer as in the unit
  gzws_lsu_addr #(
      .NUM_WARPS   (NUM_WARPS),
      .WARP_WIDTH  (WARP_WIDTH),
      .NUM_LANES   (NUM_LANES),
      .NUM_REGS    (NUM_REGS),
      .L1_SETS     (L1_SETS),
      .L1_WAYS     (L1_WAYS),
      .NUM_MSHRS   (NUM_MSHRS),
      .MSHR_TARGETS(MSHR_TARGETS),
      .NUM_SLOTS   (NUM_SLOTS)
  ) u_addr (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .dispatch_valid             (dispatch_valid),
      .dispatch_ready             (dispatch_ready),
      .dispatch_subwarp           (dispatch_subwarp),
      .csr_addr_hold              (csr_addr_hold),
      .addr_gather_alloc_valid_a  (addr_gather_alloc_valid_a),
      .addr_gather_alloc_slot_a   (addr_gather_alloc_slot_a),
      .addr_gather_alloc_entry_a  (addr_gather_alloc_entry_a),
      .addr_gather_offsets_valid_b(addr_gather_offsets_valid_b),
      .addr_gather_offsets_slot_b (addr_gather_offsets_slot_b),
      .addr_gather_offsets_b      (addr_gather_offsets_b),
      .addr_coalesce_valid_b      (addr_coalesce_valid_b),
      .addr_coalesce_subwarp_b    (addr_coalesce_subwarp_b),
      .coalesce_addr_ready_b      (coalesce_addr_ready_b),
      .gather_addr_free_valid     (gather_addr_free_valid),
      .gather_addr_free_slot      (gather_addr_free_slot),
      .addr_csr_accept_valid      (addr_csr_accept_valid),
      .addr_csr_accept_op         (addr_csr_accept_op),
      .addr_csr_busy              (addr_csr_busy)
  );

  gzws_lsu_coalesce #(
      .NUM_WARPS   (NUM_WARPS),
      .WARP_WIDTH  (WARP_WIDTH),
      .NUM_LANES   (NUM_LANES),
      .NUM_REGS    (NUM_REGS),
      .L1_SETS     (L1_SETS),
      .L1_WAYS     (L1_WAYS),
      .NUM_MSHRS   (NUM_MSHRS),
      .MSHR_TARGETS(MSHR_TARGETS),
      .NUM_SLOTS   (NUM_SLOTS)
  ) u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .addr_coalesce_valid_b       (addr_coalesce_valid_b),
      .addr_coalesce_subwarp_b     (addr_coalesce_subwarp_b),
      .coalesce_addr_ready_b       (coalesce_addr_ready_b),
      .coalesce_tags_valid_c       (coalesce_tags_valid_c),
      .coalesce_tags_access_c      (coalesce_tags_access_c),
      .tags_coalesce_ready         (tags_coalesce_ready),
      .coalesce_gather_done_valid_c(coalesce_gather_done_valid_c),
      .coalesce_gather_done_slot_c (coalesce_gather_done_slot_c),
      .coalesce_csr_illegal        (coalesce_csr_illegal)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // checks
  int    checks_passed;
  int    checks_failed;
  string test_name;

  function automatic void expect_true(bit condition, string what);
    if (condition) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (checks_failed <= 20) $display("%0t %s: %s", $time, test_name, what);
    end
  endfunction

  // reference model: every accepted sub-warp becomes its list of line accesses, or one
  // retirement when it has an illegal opcode or no valid lane
  typedef struct {
    bit          retire;
    bit          illegal;
    int          slot;
    bit          write;
    bit          last;
    logic [31:0] line;
    lanes_t      lanes;
    lanes_t      word_mask;
    lanes_t      lane_offset_valid;
    logic [31:0] lane_offset[NUM_LANES];
    logic [31:0] store_data[NUM_LANES];
  } event_s;

  dispatch_t model_accepted       [        $];
  event_s    model_events         [        $];
  int        model_owner          [NUM_SLOTS];
  int        free_due             [NUM_SLOTS];
  int        cycle_count;

  // figures the directed tests read
  int        accepted;
  int        accesses;
  int        retired;
  int        first_access_cycle;
  int        last_access_cycle;
  int        access_cycles;
  int        idle_gaps;
  int        first_dispatch_cycle;
  bit        c_busy_before;

  function automatic void expand(dispatch_t subwarp, int slot);
    lanes_t remaining;
    logic [31:0] address[NUM_LANES];
    bit illegal;
    illegal = subwarp.opcode != 8'h00 && subwarp.opcode != 8'h01;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      address[lane] = (subwarp.operand[0][lane] + subwarp.imm) >> 2;
    end
    remaining = subwarp.lane_valid;
    if (illegal || remaining == '0) begin
      event_s retirement;
      retirement.retire = 1'b1;
      retirement.illegal = illegal;
      retirement.slot = slot;
      model_events.push_back(retirement);
      return;
    end
    while (remaining != '0) begin
      event_s access;
      int leader;
      leader = 0;
      while (!remaining[leader]) leader++;
      access.retire = 1'b0;
      access.illegal = 1'b0;
      access.slot = slot;
      access.write = subwarp.opcode == 8'h01;
      access.line = address[leader] / NUM_LANES;
      access.lanes = '0;
      access.word_mask = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        access.lane_offset[lane] = address[lane] % NUM_LANES;
        access.store_data[lane]  = subwarp.operand[1][lane];
        if (remaining[lane] && address[lane] / NUM_LANES == access.line) begin
          access.lanes[lane] = 1'b1;
          if (access.write) access.word_mask[address[lane]%NUM_LANES] = 1'b1;
        end
      end
      remaining &= ~access.lanes;
      access.last = remaining == '0;
      model_events.push_back(access);
    end
  endfunction

  function automatic void check_access(event_s expected);
    expect_true(!expected.retire, "access for a sub-warp that should retire without one");
    if (expected.retire) return;
    expect_true(int'(coalesce_tags_access_c.slot) == expected.slot, "access slot");
    expect_true(coalesce_tags_access_c.write == expected.write, "access write");
    expect_true(coalesce_tags_access_c.last == expected.last, "access last");
    expect_true(coalesce_tags_access_c.line == line_t'(expected.line), $sformatf(
                "access line %0h, expected %0h", coalesce_tags_access_c.line, expected.line));
    expect_true(coalesce_tags_access_c.lanes == expected.lanes, $sformatf(
                "access lanes %h, expected %h", coalesce_tags_access_c.lanes, expected.lanes));
    expect_true(coalesce_tags_access_c.word_mask == expected.word_mask, "access word mask");
    for (int word = 0; word < NUM_LANES; word++) begin
      bit matched;
      if (!expected.write) begin
        expect_true(coalesce_tags_access_c.words[word] == '0, "load access with words");
        continue;
      end
      if (!expected.word_mask[word]) continue;
      matched = 1'b0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (expected.lanes[lane] && expected.lane_offset[lane] == word &&
            expected.store_data[lane] == coalesce_tags_access_c.words[word])
          matched = 1'b1;
      end
      expect_true(matched, $sformatf("store word %0d is no joined lane's value", word));
    end
  endfunction

  function automatic void model_reset();
    model_accepted.delete();
    model_events.delete();
    foreach (model_owner[slot]) begin
      model_owner[slot] = 0;
      free_due[slot] = -1;
    end
  endfunction

  // Compared and advanced at every rising edge, with the values of the cycle it ends.
  // A slot is returned a few cycles after its sub-warp has left the coalescer.
  function automatic void model_cycle();
    cycle_count++;
    if (addr_gather_alloc_valid_a) begin
      expect_true(model_accepted.size() != 0, "slot taken with nothing accepted");
      if (model_accepted.size() != 0) begin
        expect_true(model_owner[addr_gather_alloc_slot_a] == 0, "slot allocated twice");
        model_owner[addr_gather_alloc_slot_a] = 1;
        expand(model_accepted.pop_front(), int'(addr_gather_alloc_slot_a));
      end
    end
    if (coalesce_tags_valid_c && tags_coalesce_ready) begin
      expect_true(model_events.size() != 0, "access with nothing expected");
      if (model_events.size() != 0) begin
        event_s expected;
        expected = model_events.pop_front();
        check_access(expected);
        if (expected.last) free_due[expected.slot] = cycle_count + $urandom_range(1, 12);
      end
      accesses++;
      if (first_access_cycle < 0) first_access_cycle = cycle_count;
      if (last_access_cycle >= 0 && cycle_count - last_access_cycle > 1) idle_gaps++;
      last_access_cycle = cycle_count;
    end
    if (coalesce_gather_done_valid_c) begin
      expect_true(model_events.size() != 0, "retirement with nothing expected");
      if (model_events.size() != 0) begin
        event_s expected;
        expected = model_events.pop_front();
        expect_true(expected.retire, "retirement of a sub-warp that has accesses");
        expect_true(int'(coalesce_gather_done_slot_c) == expected.slot, "retirement slot");
        expect_true(coalesce_csr_illegal == expected.illegal, "illegal pulse");
        free_due[expected.slot] = cycle_count + $urandom_range(1, 12);
      end
      retired++;
    end else begin
      expect_true(!coalesce_csr_illegal, "illegal pulse without a retirement");
    end
    expect_true(!(coalesce_tags_valid_c && coalesce_gather_done_valid_c),
                "access and retirement in one cycle");
    if (gather_addr_free_valid) begin
      model_owner[gather_addr_free_slot] = 0;
    end
    if (dispatch_valid && dispatch_ready) begin
      model_accepted.push_back(dispatch_subwarp);
      accepted++;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_reset();
    else model_cycle();
  end

  // stimulus
  typedef enum int {
    SHAPE_RANDOM,
    SHAPE_ONE_LINE,
    SHAPE_LINES
  } shape_e;

  shape_e shape;
  int     line_count;
  int     valid_percent;
  int     ready_percent;
  int     store_percent;
  int     illegal_percent;

  // Lanes fall in line_count lines (one line per lane group), or anywhere for SHAPE_RANDOM.
  function automatic dispatch_t make_subwarp();
    dispatch_t subwarp;
    logic [31:0] base_line[4];
    int kind;
    subwarp = '0;
    kind = $urandom_range(99);
    subwarp.opcode = kind < illegal_percent ? OPCODE_W'($urandom_range(2, 255)) :
        kind < illegal_percent + store_percent ? 8'h01 : 8'h00;
    subwarp.imm = $urandom_range(1) == 0 ? 32'(-$urandom_range(3) * LINE_BYTES) :
        32'($urandom_range(255) * 4);
    subwarp.pc = $urandom;
    subwarp.tag = tag_t'($urandom);
    foreach (base_line[index]) base_line[index] = $urandom & ~32'(LINE_BYTES - 1);
    case ($urandom_range(
        4
    ))
      0: subwarp.lane_valid = lanes_t'($urandom);
      1: subwarp.lane_valid = lanes_t'(1) << $urandom_range(NUM_LANES - 1);
      default: subwarp.lane_valid = '1;
    endcase
    if (shape == SHAPE_RANDOM && $urandom_range(19) == 0) subwarp.lane_valid = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic [31:0] word;
      subwarp.lane_row[lane] = row_t'($urandom);
      case (shape)
        SHAPE_ONE_LINE: word = 32'(lane);
        SHAPE_LINES: word = 32'(lane + (lane % line_count) * NUM_LANES);
        default: word = $urandom_range(3) == 0 ? 32'(lane ^ 1) : $urandom_range(4 * NUM_LANES - 1);
      endcase
      subwarp.operand[0][lane] = base_line[0] + word * 4 - subwarp.imm;
      if (shape == SHAPE_RANDOM && $urandom_range(7) == 0) begin
        subwarp.operand[0][lane] = $urandom;
      end
      subwarp.operand[1][lane] = $urandom;
      subwarp.operand[2][lane] = $urandom;
    end
    if (shape != SHAPE_RANDOM) subwarp.lane_valid = '1;
    return subwarp;
  endfunction

  task automatic clear_inputs();
    dispatch_valid = 1'b0;
    dispatch_subwarp = '0;
    csr_addr_hold = 1'b0;
    tags_coalesce_ready = 1'b1;
    gather_addr_free_valid = 1'b0;
    gather_addr_free_slot = '0;
  endtask

  task automatic apply_reset();
    clear_inputs();
    #2;
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    expect_true(!coalesce_tags_valid_c && !coalesce_gather_done_valid_c && !coalesce_csr_illegal,
                "outputs active in reset");
    #2;
    rst_n = 1'b1;
    accepted = 0;
    accesses = 0;
    retired = 0;
    cycle_count = 0;
    first_access_cycle = -1;
    last_access_cycle = -1;
    idle_gaps = 0;
  endtask

  task automatic set_rates(int valid, int ready, int store, int illegal);
    valid_percent   = valid;
    ready_percent   = ready;
    store_percent   = store;
    illegal_percent = illegal;
  endtask

  task automatic drive_cycle();
    bit taken;
    taken = dispatch_valid && dispatch_ready;
    @(posedge clk);
    #1;
    if (taken || !dispatch_valid) begin
      dispatch_valid   = $urandom_range(99) < valid_percent;
      dispatch_subwarp = make_subwarp();
    end
    tags_coalesce_ready = $urandom_range(99) < ready_percent;
    gather_addr_free_valid = 1'b0;
    foreach (free_due[slot]) begin
      if (free_due[slot] >= 0 && free_due[slot] <= cycle_count) begin
        gather_addr_free_valid = 1'b1;
        gather_addr_free_slot = slot_t'(slot);
        free_due[slot] = -1;
        break;
      end
    end
  endtask

  task automatic drain();
    set_rates(0, 100, 0, 0);
    repeat (2 * NUM_SLOTS + 40) drive_cycle();
    expect_true(model_events.size() == 0 && model_accepted.size() == 0, $sformatf(
                "%0d accesses or retirements missing", model_events.size()));
    expect_true(!addr_csr_busy && !coalesce_tags_valid_c, "not drained");
  endtask

  // a stream of sub-warps, each of `lines` accesses, with T always ready
  task automatic run_stream(shape_e stream_shape, int lines, int store, int illegal);
    apply_reset();
    shape = stream_shape;
    line_count = lines;
    set_rates(100, 100, store, illegal);
    @(posedge clk);
    #1;
    dispatch_valid = 1'b1;
    dispatch_subwarp = make_subwarp();
    first_dispatch_cycle = cycle_count + 1;
    while (accepted < STREAM_LENGTH && cycle_count < 10 * STREAM_LENGTH) drive_cycle();
    dispatch_valid = 1'b0;
    set_rates(0, 100, store, illegal);
    while ((model_events.size() != 0 || model_accepted.size() != 0) &&
           cycle_count < 10 * STREAM_LENGTH) begin
      drive_cycle();
    end
    expect_true(accepted == STREAM_LENGTH, "stream stopped");
  endtask

  // directed tests
  // one line per sub-warp: one sub-warp per cycle through A, B and C
  task automatic test_stream_one_line();
    run_stream(SHAPE_ONE_LINE, 1, 50, 0);
    expect_true(accesses == STREAM_LENGTH, $sformatf("%0d accesses", accesses));
    expect_true(
        first_access_cycle == first_dispatch_cycle + 3, $sformatf(
        "first access %0d cycles after its handshake", first_access_cycle - first_dispatch_cycle));
    expect_true(last_access_cycle - first_access_cycle + 1 == STREAM_LENGTH, $sformatf(
                "%0d one-line sub-warps took %0d cycles",
                STREAM_LENGTH,
                last_access_cycle - first_access_cycle + 1
                ));
    drain();
  endtask

  // k lines per sub-warp: k cycles each in C with no gap between sub-warps
  task automatic test_stream_lines(int lines);
    run_stream(SHAPE_LINES, lines, 50, 0);
    expect_true(accesses == lines * STREAM_LENGTH, $sformatf("%0d accesses", accesses));
    expect_true(idle_gaps == 0 && last_access_cycle - first_access_cycle + 1 == accesses, $sformatf(
                "%0d accesses took %0d cycles", accesses, last_access_cycle - first_access_cycle + 1
                ));
    drain();
  endtask

  // illegal opcodes retire one per cycle
  task automatic test_stream_illegal();
    run_stream(SHAPE_ONE_LINE, 1, 0, 100);
    expect_true(retired == STREAM_LENGTH && accesses == 0, $sformatf(
                "%0d retired, %0d accesses", retired, accesses));
    drain();
  endtask

  // one sub-warp of each kind back to back: a load over four lines, a store with several
  // lanes on one word, an illegal opcode, an empty store and a one-lane load
  task automatic test_mixed();
    dispatch_t subwarp;
    apply_reset();
    shape = SHAPE_LINES;
    line_count = 4;
    set_rates(0, 100, 0, 0);
    @(posedge clk);
    #1;
    for (int index = 0; index < 5; index++) begin
      subwarp = make_subwarp();
      case (index)
        1: begin
          subwarp.opcode = 8'h01;
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            subwarp.operand[0][lane] = 32'h1000 + 32'((lane % 3) * 4) - subwarp.imm;
          end
        end
        2: subwarp.opcode = 8'h7F;
        3: begin
          subwarp.opcode = 8'h01;
          subwarp.lane_valid = '0;
        end
        4: subwarp.lane_valid = lanes_t'(1) << (NUM_LANES - 1);
        default: ;
      endcase
      dispatch_valid   = 1'b1;
      dispatch_subwarp = subwarp;
      for (int wait_cycles = 0; wait_cycles < 50; wait_cycles++) begin
        bit ready_now;
        ready_now = dispatch_ready;
        @(posedge clk);
        #1;
        if (ready_now) break;
      end
    end
    dispatch_valid = 1'b0;
    repeat (20) drive_cycle();
    expect_true(accesses == 4 + 1 + 1 && retired == 2, $sformatf(
                "%0d accesses and %0d retirements", accesses, retired));
    drain();
  endtask

  task automatic test_random(int seed);
    void'($urandom(seed));
    apply_reset();
    shape = SHAPE_RANDOM;
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      if (index % 500 == 0) begin
        set_rates($urandom_range(30, 100), $urandom_range(20, 100), $urandom_range(20, 60),
                  $urandom_range(0, 10));
      end
      drive_cycle();
    end
    drain();
  endtask

  // reset in the middle of traffic, then a sub-warp in the first cycle after it
  task automatic test_reset_traffic();
    void'($urandom(57));
    apply_reset();
    shape = SHAPE_RANDOM;
    set_rates(90, 50, 40, 5);
    repeat (300) drive_cycle();
    apply_reset();
    dispatch_valid   = 1'b1;
    dispatch_subwarp = make_subwarp();
    set_rates(90, 50, 40, 5);
    repeat (300) drive_cycle();
    drain();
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
    cycle_count = 0;
    rst_n = 1'b0;
    shape = SHAPE_RANDOM;
    line_count = 1;
    clear_inputs();
    set_rates(0, 100, 0, 0);
    if (!$value$plusargs("TEST=%s", selected_test)) selected_test = "";

    if (wanted("stream_one_line")) begin
      begin_test("stream_one_line");
      test_stream_one_line();
      end_test();
    end
    for (int lines = 2; lines <= 4; lines++) begin
      if (wanted($sformatf("stream_lines_%0d", lines))) begin
        begin_test($sformatf("stream_lines_%0d", lines));
        test_stream_lines(lines);
        end_test();
      end
    end
    if (wanted("stream_illegal")) begin
      begin_test("stream_illegal");
      test_stream_illegal();
      end_test();
    end
    if (wanted("mixed")) begin
      begin_test("mixed");
      test_mixed();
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
  /* verilator lint_on UNUSEDPARAM */
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
