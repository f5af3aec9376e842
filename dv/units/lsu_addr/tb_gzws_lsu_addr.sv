module tb_gzws_lsu_addr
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

  // helpers take int arguments and use their low bits, and the bound checker samples rst_n
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off SYNCASYNCNET */

  localparam int RANDOM_CYCLES = 5000;
  localparam int STREAM_LENGTH = 300;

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
  ) u_dut (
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

  // reference model, from the address and slot rules
  function automatic lsu_op_e expected_op(logic [OPCODE_W-1:0] opcode);
    if (opcode == 8'h00) return OP_LOAD;
    if (opcode == 8'h01) return OP_STORE;
    return OP_ILLEGAL;
  endfunction

  function automatic logic [31:0] lane_word_address(dispatch_t subwarp, int lane);
    logic [31:0] address;
    address = subwarp.operand[0][lane] + subwarp.imm;
    return address >> 2;
  endfunction

  dispatch_t model_buffer         [        $];
  dispatch_t model_b;
  int        model_b_slot;
  bit        model_b_valid;
  bit        model_busy           [NUM_SLOTS];
  bit        model_left_b         [NUM_SLOTS];
  int        model_returned_at    [NUM_SLOTS];
  bit        expected_ready_q;
  bit        expected_accept_q;
  lsu_op_e   expected_accept_op_q;
  bit        expected_offsets_q;
  int        cycle_count;

  // figures the directed tests read
  int        accepted;
  int        allocated;
  int        b_taken;
  int        last_accept_cycle;
  int        last_b_valid_rise;
  int        last_alloc_slot;

  function automatic void model_reset();
    model_buffer.delete();
    model_b_valid = 1'b0;
    foreach (model_busy[slot]) begin
      model_busy[slot] = 1'b0;
      model_left_b[slot] = 1'b0;
      model_returned_at[slot] = -100;
    end
    expected_ready_q   = 1'b0;
    expected_accept_q  = 1'b0;
    expected_offsets_q = 1'b0;
  endfunction

  function automatic int busy_count();
    int count;
    count = 0;
    foreach (model_busy[slot]) count += int'(model_busy[slot]);
    return count;
  endfunction

  function automatic void check_b_output();
    expect_true(int'(addr_coalesce_subwarp_b.slot) == model_b_slot, $sformatf(
                "B slot %0d, expected %0d", addr_coalesce_subwarp_b.slot, model_b_slot));
    expect_true(addr_coalesce_subwarp_b.op == expected_op(model_b.opcode), "B opcode");
    expect_true(addr_coalesce_subwarp_b.lane_valid == model_b.lane_valid, "B lane valid");
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic [31:0] word_address;
      if (!model_b.lane_valid[lane]) continue;
      word_address = lane_word_address(model_b, lane);
      expect_true(addr_coalesce_subwarp_b.lane_line[lane] == line_t'(word_address >> OFFSET_W),
                  $sformatf("B line of lane %0d", lane));
      expect_true(addr_coalesce_subwarp_b.lane_offset[lane] == offset_t'(word_address), $sformatf(
                  "B offset of lane %0d", lane));
      expect_true(addr_coalesce_subwarp_b.store_data[lane] == model_b.operand[1][lane], $sformatf(
                  "B store data of lane %0d", lane));
    end
  endfunction

  // The model is compared and advanced at every rising edge, with the values of the
  // cycle that the edge ends.
  function automatic void model_cycle();
    begin
      bit handshake;
      bit pop;
      cycle_count++;
      handshake = dispatch_valid && dispatch_ready;
      pop = model_buffer.size() != 0 && (!model_b_valid || coalesce_addr_ready_b);

      expect_true(dispatch_ready == expected_ready_q, $sformatf(
                  "dispatch_ready %0b, expected %0b", dispatch_ready, expected_ready_q));
      expect_true(addr_csr_accept_valid == expected_accept_q, "accept pulse");
      if (expected_accept_q) begin
        expect_true(addr_csr_accept_op == expected_accept_op_q, "accept opcode");
      end
      expect_true(addr_csr_busy == (model_buffer.size() != 0 || model_b_valid), "busy");
      expect_true(model_buffer.size() <= 2, "more than two sub-warps waiting in the buffer");

      // address register and offsets
      expect_true(addr_coalesce_valid_b == model_b_valid, "B valid");
      expect_true(addr_gather_offsets_valid_b == expected_offsets_q, "offsets pulse");
      if (model_b_valid) begin
        check_b_output();
      end
      if (expected_offsets_q) begin
        expect_true(int'(addr_gather_offsets_slot_b) == model_b_slot, "offsets slot");
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (model_b.lane_valid[lane]) begin
            expect_true(addr_gather_offsets_b[lane] == offset_t'(lane_word_address(model_b, lane)),
                        $sformatf("offset of lane %0d", lane));
          end
        end
      end
      if (model_b_valid && coalesce_addr_ready_b) begin
        model_b_valid = 1'b0;
        model_left_b[model_b_slot] = 1'b1;
        b_taken++;
      end

      // slot allocation
      expect_true(addr_gather_alloc_valid_a == pop, $sformatf(
                  "alloc %0b, expected %0b", addr_gather_alloc_valid_a, pop));
      if (addr_gather_alloc_valid_a && pop) begin
        dispatch_t head;
        int slot;
        head = model_buffer.pop_front();
        slot = int'(addr_gather_alloc_slot_a);
        expect_true(!model_busy[slot], $sformatf("slot %0d allocated twice", slot));
        expect_true(cycle_count - model_returned_at[slot] >= 2, $sformatf(
                    "slot %0d taken in the cycle after its return", slot));
        expect_true(addr_gather_alloc_entry_a.tag == head.tag, "entry tag");
        expect_true(addr_gather_alloc_entry_a.op == expected_op(head.opcode), "entry opcode");
        expect_true(addr_gather_alloc_entry_a.lane_valid == head.lane_valid, "entry lanes");
        expect_true(addr_gather_alloc_entry_a.lane_row == head.lane_row, "entry rows");
        model_busy[slot] = 1'b1;
        model_left_b[slot] = 1'b0;
        model_b = head;
        model_b_slot = slot;
        model_b_valid = 1'b1;
        last_b_valid_rise = cycle_count + 1;
        last_alloc_slot = slot;
        allocated++;
      end
      expected_offsets_q = pop;

      // slot return
      if (gather_addr_free_valid) begin
        expect_true(model_busy[gather_addr_free_slot], "free of a slot that is not busy");
        model_busy[gather_addr_free_slot] = 1'b0;
        model_left_b[gather_addr_free_slot] = 1'b0;
        model_returned_at[gather_addr_free_slot] = cycle_count;
      end

      // accept
      if (handshake) begin
        model_buffer.push_back(dispatch_subwarp);
        accepted++;
        last_accept_cycle = cycle_count;
      end
      expected_accept_q = handshake;
      expected_accept_op_q = expected_op(dispatch_subwarp.opcode);

      // A slot returned in this cycle counts as free from the next one.
      expected_ready_q = !csr_addr_hold && model_buffer.size() <= 1 &&
          NUM_SLOTS - busy_count() - int'(gather_addr_free_valid) > model_buffer.size();
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_reset();
    else model_cycle();
  end

  // stimulus
  function automatic dispatch_t random_subwarp();
    dispatch_t subwarp;
    int kind;
    subwarp = '0;
    kind = $urandom_range(9);
    subwarp.opcode = kind < 4 ? 8'h00 : kind < 8 ? 8'h01 : OPCODE_W'($urandom_range(2, 255));
    subwarp.imm = $urandom_range(3) == 0 ? -($urandom_range(64)) : $urandom;
    subwarp.pc = $urandom;
    subwarp.tag = tag_t'($urandom);
    case ($urandom_range(
        3
    ))
      0: subwarp.lane_valid = '1;
      1: subwarp.lane_valid = lanes_t'($urandom_range(1)) << $urandom_range(NUM_LANES - 1);
      default: subwarp.lane_valid = lanes_t'($urandom);
    endcase
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      subwarp.lane_row[lane] = row_t'($urandom);
      subwarp.operand[0][lane] = $urandom_range(3) == 0 ? 32'hFFFF_FFC0 + $urandom_range(63) :
          $urandom;
      subwarp.operand[1][lane] = $urandom;
      subwarp.operand[2][lane] = $urandom;
    end
    return subwarp;
  endfunction

  int ready_percent;
  int valid_percent;
  int free_percent;
  bit free_enable;

  task automatic clear_inputs();
    dispatch_valid = 1'b0;
    dispatch_subwarp = '0;
    csr_addr_hold = 1'b0;
    coalesce_addr_ready_b = 1'b1;
    gather_addr_free_valid = 1'b0;
    gather_addr_free_slot = '0;
  endtask

  task automatic apply_reset();
    clear_inputs();
    #2;
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    expect_true(
        !dispatch_ready && !addr_coalesce_valid_b && !addr_csr_busy && !addr_gather_alloc_valid_a,
        "outputs active in reset");
    #2;
    rst_n = 1'b1;
    accepted = 0;
    allocated = 0;
    b_taken = 0;
    cycle_count = 0;
  endtask

  // one cycle of drivers: a presented sub-warp stays until it is taken, and one slot that
  // has left B may be returned
  task automatic drive_cycle();
    bit taken;
    taken = dispatch_valid && dispatch_ready;
    @(posedge clk);
    #1;
    if (taken || !dispatch_valid) begin
      dispatch_valid   = $urandom_range(99) < valid_percent;
      dispatch_subwarp = random_subwarp();
    end
    coalesce_addr_ready_b  = $urandom_range(99) < ready_percent;
    gather_addr_free_valid = 1'b0;
    if (free_enable && $urandom_range(99) < free_percent) begin
      int candidates[$];
      foreach (model_left_b[slot])
      if (model_left_b[slot] && model_busy[slot]) candidates.push_back(slot);
      if (candidates.size() != 0) begin
        gather_addr_free_valid = 1'b1;
        gather_addr_free_slot  = slot_t'(candidates[$urandom_range(candidates.size()-1)]);
      end
    end
  endtask

  task automatic set_rates(int valid, int ready, int free);
    valid_percent = valid;
    ready_percent = ready;
    free_percent  = free;
    free_enable   = 1'b1;
  endtask

  task automatic drain();
    set_rates(0, 100, 100);
    repeat (4 * NUM_SLOTS) drive_cycle();
    expect_true(!addr_csr_busy && busy_count() == 0, "not drained");
  endtask

  // directed tests
  task automatic test_reset_ready();
    apply_reset();
    #1;
    expect_true(!dispatch_ready, "dispatch_ready high before the first edge after reset");
    dispatch_valid   = 1'b1;
    dispatch_subwarp = random_subwarp();
    @(posedge clk);
    #1;
    expect_true(dispatch_ready, "dispatch_ready low after the first edge");
    @(posedge clk);
    #1;
    dispatch_valid = 1'b0;
    expect_true(accepted == 1, "sub-warp of the first ready cycle not taken");
    drain();
  endtask

  // handshake in cycle 0, slot in cycle 1, B valid in cycle 2
  task automatic test_latency();
    int start;
    apply_reset();
    repeat (3) @(posedge clk);
    #1;
    dispatch_valid = 1'b1;
    dispatch_subwarp = random_subwarp();
    start = cycle_count + 1;
    @(posedge clk);
    #1;
    dispatch_valid = 1'b0;
    expect_true(addr_gather_alloc_valid_a && !addr_coalesce_valid_b, "no slot in cycle 1");
    @(posedge clk);
    #1;
    expect_true(addr_coalesce_valid_b && addr_gather_offsets_valid_b, "B not valid in cycle 2");
    expect_true(last_b_valid_rise == start + 2, $sformatf(
                "B valid %0d cycles after the handshake", last_b_valid_rise - start));
    drain();
  endtask

  // one sub-warp per cycle in and out when B is always taken
  task automatic test_stream();
    int first_cycle;
    int ready_cycles;
    apply_reset();
    set_rates(100, 100, 100);
    @(posedge clk);
    #1;
    dispatch_valid   = 1'b1;
    dispatch_subwarp = random_subwarp();
    first_cycle      = cycle_count + 1;
    ready_cycles     = 0;
    while (accepted < STREAM_LENGTH && cycle_count < 10 * STREAM_LENGTH) begin
      ready_cycles += int'(dispatch_ready);
      drive_cycle();
    end
    dispatch_valid = 1'b0;
    expect_true(last_accept_cycle - first_cycle + 1 == STREAM_LENGTH, $sformatf(
                "%0d sub-warps took %0d cycles", STREAM_LENGTH, last_accept_cycle - first_cycle + 1
                ));
    expect_true(ready_cycles == STREAM_LENGTH, "dispatch_ready dropped in the stream");
    set_rates(0, 100, 100);
    repeat (3) drive_cycle();
    expect_true(b_taken == STREAM_LENGTH, $sformatf("%0d sub-warps left B", b_taken));
    drain();
  endtask

  // with no returns exactly NUM_SLOTS sub-warps are taken, and a returned slot is reused
  task automatic test_slots_exhausted();
    int slot;
    apply_reset();
    set_rates(100, 100, 0);
    free_enable = 1'b0;
    repeat (NUM_SLOTS + 20) drive_cycle();
    expect_true(accepted == NUM_SLOTS, $sformatf("%0d taken with %0d slots", accepted, NUM_SLOTS));
    expect_true(!dispatch_ready, "dispatch_ready high with every slot busy");
    slot = $urandom_range(NUM_SLOTS - 1);
    @(posedge clk);
    #1;
    gather_addr_free_valid = 1'b1;
    gather_addr_free_slot  = slot_t'(slot);
    @(posedge clk);
    #1;
    gather_addr_free_valid = 1'b0;
    repeat (6) @(posedge clk);
    #1;
    expect_true(accepted == NUM_SLOTS + 1 && allocated == NUM_SLOTS + 1,
                "returned slot not used again");
    expect_true(last_alloc_slot == slot, $sformatf(
                "slot %0d allocated, %0d was the free one", last_alloc_slot, slot));
    drain();
  endtask

  // CONTROL.INVALIDATE holds dispatch, and the unit drains behind it
  task automatic test_hold();
    apply_reset();
    set_rates(100, 100, 100);
    repeat (20) drive_cycle();
    csr_addr_hold = 1'b1;
    gather_addr_free_valid = 1'b0;
    @(posedge clk);
    #1;
    expect_true(!dispatch_ready, "dispatch_ready high in the cycle after the hold");
    repeat (6) @(posedge clk);
    #1;
    expect_true(!addr_csr_busy, "busy with the hold on and nothing taken");
    csr_addr_hold = 1'b0;
    repeat (50) drive_cycle();
    drain();
  endtask

  // B held for a long time fills the buffer and stops dispatch
  task automatic test_backpressure();
    apply_reset();
    set_rates(100, 0, 100);
    repeat (30) drive_cycle();
    expect_true(accepted == 3, $sformatf("%0d taken behind a held B", accepted));
    set_rates(100, 100, 100);
    repeat (100) drive_cycle();
    set_rates(80, 30, 50);
    repeat (400) drive_cycle();
    drain();
  endtask

  task automatic test_random(int seed);
    void'($urandom(seed));
    apply_reset();
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      if (index % 500 == 0) begin
        set_rates($urandom_range(30, 100), $urandom_range(20, 100), $urandom_range(10, 60));
      end
      csr_addr_hold = $urandom_range(199) == 0 ? 1'b1 : csr_addr_hold && $urandom_range(9) != 0;
      drive_cycle();
    end
    csr_addr_hold = 1'b0;
    drain();
  endtask

  // reset in the middle of traffic, then a sub-warp in the first cycle after it
  task automatic test_reset_traffic();
    void'($urandom(91));
    apply_reset();
    set_rates(90, 60, 40);
    repeat (300) drive_cycle();
    apply_reset();
    expect_true(busy_count() == 0, "slots survive reset");
    dispatch_valid   = 1'b1;
    dispatch_subwarp = random_subwarp();
    @(posedge clk);
    #1;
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
    clear_inputs();
    set_rates(0, 100, 0);
    if (!$value$plusargs("TEST=%s", selected_test)) selected_test = "";

    if (wanted("reset_ready")) begin
      begin_test("reset_ready");
      test_reset_ready();
      end_test();
    end
    if (wanted("latency")) begin
      begin_test("latency");
      test_latency();
      end_test();
    end
    if (wanted("stream")) begin
      begin_test("stream");
      test_stream();
      end_test();
    end
    if (wanted("slots_exhausted")) begin
      begin_test("slots_exhausted");
      test_slots_exhausted();
      end_test();
    end
    if (wanted("hold")) begin
      begin_test("hold");
      test_hold();
      end_test();
    end
    if (wanted("backpressure")) begin
      begin_test("backpressure");
      test_backpressure();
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
