module tb_gzws_lsu_memq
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
    parameter int MEM_QUEUE_DEPTH = 4,
    `include "gzws_types.svh",
    `include "gzws_lsu_types.svh"
);

  // the bound checker samples rst_n
  /* verilator lint_off SYNCASYNCNET */

  localparam int RANDOM_CYCLES = 4000;

  logic         clk;
  logic         rst_n;
  logic         tags_memq_push_valid_t;
  mem_request_t tags_memq_push_t;
  logic         memq_tags_space;
  logic         mem_request_valid;
  logic         mem_request_ready;
  mem_request_t mem_request;
  logic         fill_memq_ack_valid;
  logic         fill_memq_ack_error;
  logic         memq_csr_write_error;
  logic         memq_csr_protocol_error;
  logic         memq_csr_busy;

  gzws_lsu_memq #(
      .NUM_WARPS      (NUM_WARPS),
      .WARP_WIDTH     (WARP_WIDTH),
      .NUM_LANES      (NUM_LANES),
      .NUM_REGS       (NUM_REGS),
      .L1_SETS        (L1_SETS),
      .L1_WAYS        (L1_WAYS),
      .NUM_MSHRS      (NUM_MSHRS),
      .MSHR_TARGETS   (MSHR_TARGETS),
      .NUM_SLOTS      (NUM_SLOTS),
      .MEM_QUEUE_DEPTH(MEM_QUEUE_DEPTH)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .tags_memq_push_valid_t (tags_memq_push_valid_t),
      .tags_memq_push_t       (tags_memq_push_t),
      .memq_tags_space        (memq_tags_space),
      .mem_request_valid      (mem_request_valid),
      .mem_request_ready      (mem_request_ready),
      .mem_request            (mem_request),
      .fill_memq_ack_valid    (fill_memq_ack_valid),
      .fill_memq_ack_error    (fill_memq_ack_error),
      .memq_csr_write_error   (memq_csr_write_error),
      .memq_csr_protocol_error(memq_csr_protocol_error),
      .memq_csr_busy          (memq_csr_busy)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // reference model: requests pushed and not yet sent, writes sent and not acknowledged
  mem_request_t model_queue       [$];
  int           model_outstanding;
  int           sent_reads;
  int           sent_writes;
  int           write_errors;
  int           protocol_errors;

  bit           checking;
  int           checks_passed;
  int           checks_failed;
  string        test_name;

  task automatic expect_true(bit condition, string what);
    if (condition) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (checks_failed <= 20) $display("%0t %s: %s", $time, test_name, what);
    end
  endtask

  function automatic void model_reset();
    model_queue.delete();
    model_outstanding = 0;
  endfunction

  function automatic bit expected_valid();
    if (model_queue.size() == 0) return 1'b0;
    return !(model_queue[0].write && model_outstanding == WRITES_OUTSTANDING_MAX);
  endfunction

  // Outputs are compared at the falling edge, when the inputs of the cycle are settled, and
  // the model then takes the transfers of the cycle.
  task automatic check_cycle();
    bit ack_expected;
    if (!rst_n) begin
      expect_true(!mem_request_valid, "request presented in reset");
    end else if (checking) begin
      expect_true(memq_tags_space == (model_queue.size() < MEM_QUEUE_DEPTH), $sformatf(
                  "space %0b with %0d queued", memq_tags_space, model_queue.size()));
      expect_true(mem_request_valid == expected_valid(), $sformatf(
                  "request valid %0b, %0d queued, %0d writes outstanding",
                  mem_request_valid,
                  model_queue.size(),
                  model_outstanding
                  ));
      if (mem_request_valid && model_queue.size() != 0) begin
        expect_true(mem_request == model_queue[0], "request out of order or changed");
      end
      expect_true(memq_csr_busy == (model_queue.size() != 0 || model_outstanding != 0),
                  "busy flag");
      ack_expected = fill_memq_ack_valid && model_outstanding != 0;
      expect_true(memq_csr_protocol_error == (fill_memq_ack_valid && model_outstanding == 0),
                  "protocol error flag");
      expect_true(memq_csr_write_error == (ack_expected && fill_memq_ack_error),
                  "write error flag");

      // transfers of this cycle
      if (mem_request_valid && mem_request_ready && model_queue.size() != 0) begin
        if (model_queue[0].write) begin
          model_outstanding++;
          sent_writes++;
        end else begin
          sent_reads++;
        end
        void'(model_queue.pop_front());
      end
      if (ack_expected) model_outstanding--;
      if (memq_csr_write_error) write_errors++;
      if (memq_csr_protocol_error) protocol_errors++;
      if (tags_memq_push_valid_t) begin
        expect_true(memq_tags_space, "push without space");
        model_queue.push_back(tags_memq_push_t);
      end
    end
  endtask

  always @(negedge clk) check_cycle();

  // stimulus
  function automatic mem_request_t make_request(bit write);
    mem_request_t request;
    request = '0;
    request.write = write;
    request.line = line_t'({$urandom, $urandom});
    if (write) begin
      request.word_mask = lanes_t'($urandom) | lanes_t'(1);
      for (int word = 0; word < NUM_LANES; word++) begin
        if (request.word_mask[word]) request.data[word] = $urandom;
      end
    end else begin
      request.mshr = mshr_t'($urandom);
    end
    return request;
  endfunction

  task automatic clear_inputs();
    tags_memq_push_valid_t = 1'b0;
    tags_memq_push_t = '0;
    mem_request_ready = 1'b0;
    fill_memq_ack_valid = 1'b0;
    fill_memq_ack_error = 1'b0;
  endtask

  task automatic cycle();
    @(posedge clk);
    #1;
    tags_memq_push_valid_t = 1'b0;
    fill_memq_ack_valid = 1'b0;
    fill_memq_ack_error = 1'b0;
  endtask

  task automatic apply_reset();
    clear_inputs();
    rst_n = 1'b0;
    model_reset();
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // one push when the registered space allows it
  task automatic push(bit write);
    #1;
    if (memq_tags_space) begin
      tags_memq_push_valid_t = 1'b1;
      tags_memq_push_t = make_request(write);
    end
  endtask

  // An acknowledge is owed for every write sent; it is given later, at a random cycle. The
  // owed count is the model's, so an acknowledge beyond it is a protocol fault.
  task automatic acknowledge(bit error);
    fill_memq_ack_valid = 1'b1;
    fill_memq_ack_error = error;
  endtask

  task automatic drain(int ack_percent);
    int guard;
    guard = 0;
    mem_request_ready = 1'b1;
    while ((model_queue.size() != 0 || model_outstanding != 0) && guard < 2000) begin
      if (model_outstanding != 0 && $urandom_range(99) < ack_percent) acknowledge(1'b0);
      cycle();
      guard++;
    end
    expect_true(guard < 2000, "queue did not drain");
    #2;
    expect_true(!memq_csr_busy && memq_tags_space, "not idle after drain");
    cycle();
  endtask

  // directed tests
  task automatic test_order();
    mem_request_t first;
    apply_reset();
    mem_request_ready = 1'b0;
    for (int index = 0; index < MEM_QUEUE_DEPTH; index++) begin
      push(index % 2 == 1);
      cycle();
    end
    expect_true(!memq_tags_space, "space with a full queue");
    first = model_queue[0];
    repeat (3) cycle();
    expect_true(mem_request_valid && mem_request == first, "head not held under backpressure");
    mem_request_ready = 1'b1;
    repeat (MEM_QUEUE_DEPTH) cycle();
    expect_true(sent_reads + sent_writes == MEM_QUEUE_DEPTH, "queue not emptied in order");
    drain(50);
  endtask

  // a write and a push meet the acknowledge of another write
  task automatic test_same_cycle();
    apply_reset();
    mem_request_ready = 1'b1;
    push(1'b1);
    cycle();
    push(1'b1);
    cycle();
    acknowledge(1'b0);
    push(1'b0);
    cycle();
    expect_true(model_outstanding == 1, "write and acknowledge in one cycle miscounted");
    drain(100);
  endtask

  task automatic test_errors();
    apply_reset();
    mem_request_ready = 1'b1;
    acknowledge(1'b0);
    cycle();
    acknowledge(1'b1);
    cycle();
    expect_true(protocol_errors == 2 && write_errors == 0, "acknowledge with none outstanding");
    push(1'b1);
    cycle();
    repeat (2) cycle();
    acknowledge(1'b1);
    cycle();
    expect_true(write_errors == 1 && protocol_errors == 2, "write error not reported once");
    acknowledge(1'b0);
    cycle();
    expect_true(protocol_errors == 3 && !memq_csr_busy, "extra acknowledge counted");
    cycle();
  endtask

  // Writes stop at the acknowledge limit and a read behind them waits, because the queue keeps
  // its order. One acknowledge lets the next write go.
  task automatic test_write_limit();
    apply_reset();
    mem_request_ready = 1'b1;
    for (int index = 0; index < WRITES_OUTSTANDING_MAX + 1; index++) begin
      push(1'b1);
      cycle();
      while (!memq_tags_space) cycle();
    end
    push(1'b0);
    cycle();
    repeat (MEM_QUEUE_DEPTH + 2) cycle();
    expect_true(model_outstanding == WRITES_OUTSTANDING_MAX, "writes sent past the limit");
    expect_true(!mem_request_valid && model_queue.size() == 2, "write presented at the limit");
    acknowledge(1'b0);
    cycle();
    #2;
    expect_true(mem_request_valid && mem_request.write, "write held after an acknowledge");
    cycle();
    #2;
    expect_true(mem_request_valid && !mem_request.write, "read behind the write not presented");
    drain(100);
  endtask

  // random traffic against the model, with extra acknowledges now and then
  task automatic random_cycle(int push_percent, int ready_percent, int ack_percent);
    mem_request_ready = $urandom_range(99) < ready_percent;
    if ($urandom_range(99) < push_percent) push(1'($urandom_range(1)));
    if (model_outstanding != 0 && $urandom_range(99) < ack_percent) begin
      acknowledge(1'($urandom_range(15) == 0));
    end else if (model_outstanding == 0 && $urandom_range(199) == 0) begin
      acknowledge(1'($urandom_range(1)));
    end
    cycle();
  endtask

  task automatic test_random(int seed);
    void'($urandom(seed));
    apply_reset();
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      case ((index / 500) % 4)
        0: random_cycle(60, 80, 40);
        1: random_cycle(90, 30, 20);
        2: random_cycle(30, 100, 70);
        default: random_cycle(80, 60, 5);
      endcase
    end
    drain(50);
    expect_true(sent_writes > 100 && sent_reads > 100, "too little random traffic");
  endtask

  // reset in the middle of traffic, then a push in the first cycle after it
  task automatic test_reset_traffic();
    void'($urandom(91));
    apply_reset();
    repeat (300) random_cycle(80, 40, 20);
    #2;
    rst_n = 1'b0;
    clear_inputs();
    model_reset();
    @(posedge clk);
    #1;
    expect_true(!mem_request_valid && !memq_csr_busy && memq_tags_space, "state survives reset");
    rst_n = 1'b1;
    mem_request_ready = 1'b1;
    push(1'b1);
    cycle();
    #2;
    expect_true(mem_request_valid && mem_request.write, "push after reset not presented");
    cycle();
    acknowledge(1'b1);
    cycle();
    expect_true(write_errors != 0 && model_outstanding == 0, "write after reset not counted");
    repeat (200) random_cycle(60, 60, 40);
    drain(50);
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
    sent_reads = 0;
    sent_writes = 0;
    write_errors = 0;
    protocol_errors = 0;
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
    model_reset();
    clear_inputs();
    if (!$value$plusargs("TEST=%s", selected_test)) selected_test = "";

    if (wanted("order")) begin
      begin_test("order");
      test_order();
      end_test();
    end
    if (wanted("same_cycle")) begin
      begin_test("same_cycle");
      test_same_cycle();
      end_test();
    end
    if (wanted("errors")) begin
      begin_test("errors");
      test_errors();
      end_test();
    end
    if (wanted("write_limit")) begin
      begin_test("write_limit");
      test_write_limit();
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

endmodule
