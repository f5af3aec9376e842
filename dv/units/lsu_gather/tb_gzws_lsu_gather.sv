module tb_gzws_lsu_gather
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

  // helpers take int slots and use their low bits, and the bound checkers sample rst_n
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off SYNCASYNCNET */

  localparam int RANDOM_CYCLES = 4000;
  localparam int KNOWN_LINES = 8;
  localparam int LOCATIONS = L1_SETS * L1_WAYS;

  logic          clk;
  logic          rst_n;
  logic          addr_gather_alloc_valid_a;
  slot_t         addr_gather_alloc_slot_a;
  slot_entry_t   addr_gather_alloc_entry_a;
  logic          addr_gather_offsets_valid_b;
  slot_t         addr_gather_offsets_slot_b;
  lane_offsets_t addr_gather_offsets_b;
  logic          coalesce_gather_done_valid_c;
  slot_t         coalesce_gather_done_slot_c;
  logic          tags_gather_done_valid_t;
  slot_t         tags_gather_done_slot_t;
  logic          tags_data_valid_d;
  data_request_t tags_data_request_d;
  logic          fill_data_valid_d;
  data_request_t fill_data_request_d;
  logic          data_gather_serve_valid_s;
  serve_t        data_gather_serve_s;
  logic          writeback_valid;
  logic          writeback_ready;
  writeback_t    writeback_record;
  logic          gather_addr_free_valid;
  slot_t         gather_addr_free_slot;
  logic          gather_csr_busy;

  gzws_lsu_data #(
      .NUM_WARPS   (NUM_WARPS),
      .WARP_WIDTH  (WARP_WIDTH),
      .NUM_LANES   (NUM_LANES),
      .NUM_REGS    (NUM_REGS),
      .L1_SETS     (L1_SETS),
      .L1_WAYS     (L1_WAYS),
      .NUM_MSHRS   (NUM_MSHRS),
      .MSHR_TARGETS(MSHR_TARGETS),
      .NUM_SLOTS   (NUM_SLOTS)
  ) u_data (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .tags_data_valid_d        (tags_data_valid_d),
      .tags_data_request_d      (tags_data_request_d),
      .fill_data_valid_d        (fill_data_valid_d),
      .fill_data_request_d      (fill_data_request_d),
      .data_gather_serve_valid_s(data_gather_serve_valid_s),
      .data_gather_serve_s      (data_gather_serve_s)
  );

  gzws_lsu_gather #(
      .NUM_WARPS   (NUM_WARPS),
      .WARP_WIDTH  (WARP_WIDTH),
      .NUM_LANES   (NUM_LANES),
      .NUM_REGS    (NUM_REGS),
      .L1_SETS     (L1_SETS),
      .L1_WAYS     (L1_WAYS),
      .NUM_MSHRS   (NUM_MSHRS),
      .MSHR_TARGETS(MSHR_TARGETS),
      .NUM_SLOTS   (NUM_SLOTS)
  ) u_gather (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .addr_gather_alloc_valid_a   (addr_gather_alloc_valid_a),
      .addr_gather_alloc_slot_a    (addr_gather_alloc_slot_a),
      .addr_gather_alloc_entry_a   (addr_gather_alloc_entry_a),
      .addr_gather_offsets_valid_b (addr_gather_offsets_valid_b),
      .addr_gather_offsets_slot_b  (addr_gather_offsets_slot_b),
      .addr_gather_offsets_b       (addr_gather_offsets_b),
      .coalesce_gather_done_valid_c(coalesce_gather_done_valid_c),
      .coalesce_gather_done_slot_c (coalesce_gather_done_slot_c),
      .tags_gather_done_valid_t    (tags_gather_done_valid_t),
      .tags_gather_done_slot_t     (tags_gather_done_slot_t),
      .data_gather_serve_valid_s   (data_gather_serve_valid_s),
      .data_gather_serve_s         (data_gather_serve_s),
      .writeback_valid             (writeback_valid),
      .writeback_ready             (writeback_ready),
      .writeback_record            (writeback_record),
      .gather_addr_free_valid      (gather_addr_free_valid),
      .gather_addr_free_slot       (gather_addr_free_slot),
      .gather_csr_busy             (gather_csr_busy)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reference model. A slot is busy from its allocation until the cycle the unit frees it.
  // Loads are split into targets by the testbench, each served by a hit or by a fill, and
  // the words a lane gets follow from the model of the array and the lane's offset.
  typedef enum int {
    SLOT_IDLE,
    SLOT_ALLOCATED,
    SLOT_ADDRESSED
  } slot_phase_e;

  slot_phase_e   slot_phase           [NUM_SLOTS];
  slot_entry_t   slot_entry           [NUM_SLOTS];
  lane_offsets_t slot_offsets         [NUM_SLOTS];
  int            slot_offsets_due     [NUM_SLOTS];
  lanes_t        slot_unassigned      [NUM_SLOTS];
  lanes_t        slot_unserved        [NUM_SLOTS];
  lane_data_t    slot_data            [NUM_SLOTS];
  bit            slot_done            [NUM_SLOTS];
  int            slot_free_earliest   [NUM_SLOTS];

  lane_data_t    array_line           [LOCATIONS];
  int            known_location       [        $];
  target_t       miss_targets         [        $];

  // fill in progress
  target_t       fill_targets         [        $];
  lane_data_t    fill_line;
  bit            fill_error;
  bit            fill_installed;
  int            fill_location;

  // serve expected in S, and records expected on the writeback port in free order
  bit            serve_expected;
  serve_t        serve_expected_value;
  bit            serve_pending;
  serve_t        serve_pending_value;
  writeback_t    records_expected     [        $];

  int            cycle_count;
  int            allocations;
  int            records_seen;
  int            consecutive_returns;
  int            longest_return_run;
  int            first_valid_cycle;

  bit            checking;
  int            checks_passed;
  int            checks_failed;
  string         test_name;

  task automatic expect_true(bit condition, string what);
    if (condition) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (checks_failed <= 20) $display("%0t %s: %s", $time, test_name, what);
    end
  endtask

  function automatic void model_reset();
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_phase[slot] = SLOT_IDLE;
      slot_done[slot]  = 1'b0;
    end
    miss_targets.delete();
    fill_targets.delete();
    fill_installed = 1'b0;
    records_expected.delete();
    serve_expected = 1'b0;
    serve_pending = 1'b0;
    consecutive_returns = 0;
    first_valid_cycle = -1;
  endfunction

  function automatic int location_of(data_request_t request);
    return int'(request.set) * L1_WAYS + ((L1_WAYS > 1) ? int'(request.way) : 0);
  endfunction

  function automatic data_request_t request_at(int location);
    data_request_t request;
    request = '0;
    request.set = set_t'(location / L1_WAYS);
    request.way = way_t'(location % L1_WAYS);
    return request;
  endfunction

  function automatic bit slot_complete(int slot);
    if (slot_entry[slot].op == OP_LOAD && slot_entry[slot].lane_valid != '0) begin
      return slot_unserved[slot] == '0;
    end
    return slot_done[slot];
  endfunction

  function automatic writeback_t expected_record(int slot);
    writeback_t record;
    record = '0;
    record.tag = slot_entry[slot].tag;
    record.lane_valid = slot_entry[slot].lane_valid;
    record.lane_row = slot_entry[slot].lane_row;
    record.data = slot_data[slot];
    record.write = slot_entry[slot].op != OP_STORE && slot_entry[slot].tag.dst_valid;
    return record;
  endfunction

  // lanes of one target take the words of the line at their offsets
  function automatic void model_serve(target_t target, lane_data_t line);
    int slot;
    slot = int'(target.slot);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (target.lanes[lane]) slot_data[slot][lane] = line[slot_offsets[slot][lane]];
    end
    slot_unserved[slot] = slot_unserved[slot] & ~target.lanes;
    if (slot_unserved[slot] == '0) slot_free_earliest[slot] = cycle_count + 2;
    serve_pending = 1'b1;
    serve_pending_value.target = target;
    serve_pending_value.line_data = line;
  endfunction

  // checks at the falling edge, after the inputs of the cycle are settled
  task automatic check_cycle();
    if (!rst_n) begin
      expect_true(!writeback_valid && !data_gather_serve_valid_s && !gather_addr_free_valid,
                  "output valid in reset");
    end else if (checking) begin
      expect_true(data_gather_serve_valid_s == serve_expected, "serve valid in S");
      if (serve_expected && data_gather_serve_valid_s) begin
        expect_true(data_gather_serve_s.target == serve_expected_value.target, "serve target in S");
        expect_true(data_gather_serve_s.line_data == serve_expected_value.line_data, $sformatf(
                    "line data in S for slot %0d", serve_expected_value.target.slot));
      end

      // a slot is freed when the issue stage takes its record, so NUM_SLOTS bounds what is in flight
      expect_true(gather_addr_free_valid == (writeback_valid && writeback_ready),
                  "slot freed apart from the writeback handshake");
      if (gather_addr_free_valid) begin
        int slot;
        slot = int'(gather_addr_free_slot);
        expect_true(slot_phase[slot] == SLOT_ADDRESSED && slot_complete(slot), $sformatf(
                    "slot %0d freed before it completed", slot));
        expect_true(cycle_count >= slot_free_earliest[slot], $sformatf(
                    "slot %0d freed in the cycle it completed", slot));
        records_expected.push_back(expected_record(slot));
        slot_phase[slot] = SLOT_IDLE;
      end

      if (writeback_valid && writeback_ready) begin
        records_seen++;
        consecutive_returns++;
        if (consecutive_returns > longest_return_run) longest_return_run = consecutive_returns;
        if (records_expected.size() == 0) begin
          expect_true(1'b0, "record without a freed slot");
        end else begin
          writeback_t expected;
          expected = records_expected.pop_front();
          expect_true(writeback_record == expected, $sformatf(
                      "record of slot %0d: got %h, expected %h",
                      expected.tag.dst_reg,
                      writeback_record.data,
                      expected.data
                      ));
        end
      end else begin
        consecutive_returns = 0;
      end
      if (writeback_valid && first_valid_cycle < 0) first_valid_cycle = cycle_count;
    end
  endtask

  always @(negedge clk) check_cycle();

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
  end

  // drive phase, just after the rising edge: the serve of the last D request is due in S
  task automatic cycle();
    @(posedge clk);
    #1;
    serve_expected = serve_pending;
    serve_expected_value = serve_pending_value;
    serve_pending = 1'b0;
    addr_gather_alloc_valid_a = 1'b0;
    addr_gather_offsets_valid_b = 1'b0;
    coalesce_gather_done_valid_c = 1'b0;
    tags_gather_done_valid_t = 1'b0;
    tags_data_valid_d = 1'b0;
    fill_data_valid_d = 1'b0;
  endtask

  task automatic clear_inputs();
    addr_gather_alloc_valid_a = 1'b0;
    addr_gather_alloc_slot_a = '0;
    addr_gather_alloc_entry_a = '0;
    addr_gather_offsets_valid_b = 1'b0;
    addr_gather_offsets_slot_b = '0;
    addr_gather_offsets_b = '0;
    coalesce_gather_done_valid_c = 1'b0;
    coalesce_gather_done_slot_c = '0;
    tags_gather_done_valid_t = 1'b0;
    tags_gather_done_slot_t = '0;
    tags_data_valid_d = 1'b0;
    tags_data_request_d = '0;
    fill_data_valid_d = 1'b0;
    fill_data_request_d = '0;
    writeback_ready = 1'b1;
  endtask

  task automatic apply_reset();
    clear_inputs();
    rst_n = 1'b0;
    model_reset();
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // stimulus, one item of each port per cycle
  function automatic int free_slot();
    int candidates[$];
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (slot_phase[slot] == SLOT_IDLE) candidates.push_back(slot);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  task automatic allocate(int slot, lsu_op_e op, lanes_t lanes, int offsets_delay);
    slot_entry_t entry;
    entry.tag.warp = warp_t'($urandom);
    entry.tag.dst_reg = reg_t'(slot);
    entry.tag.dst_valid = 1'($urandom);
    entry.tag.branch = 1'($urandom);
    entry.op = op;
    entry.lane_valid = lanes;
    entry.lane_row = lane_rows_t'({$urandom, $urandom});
    addr_gather_alloc_valid_a = 1'b1;
    addr_gather_alloc_slot_a = slot_t'(slot);
    addr_gather_alloc_entry_a = entry;
    slot_phase[slot] = SLOT_ALLOCATED;
    slot_entry[slot] = entry;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      slot_offsets[slot][lane] = offset_t'($urandom);
    end
    slot_offsets_due[slot] = cycle_count + offsets_delay;
    slot_unassigned[slot] = (op == OP_LOAD) ? lanes : '0;
    slot_unserved[slot] = slot_unassigned[slot];
    slot_data[slot] = '0;
    slot_done[slot] = 1'b0;
    slot_free_earliest[slot] = 0;
    allocations++;
  endtask

  function automatic lsu_op_e random_op();
    int pick;
    pick = $urandom_range(19);
    if (pick < 12) return OP_LOAD;
    if (pick < 17) return OP_STORE;
    return OP_ILLEGAL;
  endfunction

  function automatic lanes_t random_lanes();
    if ($urandom_range(19) == 0) return '0;
    if ($urandom_range(3) == 0) return '1;
    return lanes_t'($urandom);
  endfunction

  task automatic drive_offsets();
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (slot_phase[slot] == SLOT_ALLOCATED && slot_offsets_due[slot] <= cycle_count) begin
        addr_gather_offsets_valid_b = 1'b1;
        addr_gather_offsets_slot_b = slot_t'(slot);
        addr_gather_offsets_b = slot_offsets[slot];
        slot_phase[slot] = SLOT_ADDRESSED;
        // a slot is accessed no earlier than the cycle after its offsets
        slot_offsets_due[slot] = cycle_count + 1;
        return;
      end
    end
  endtask

  function automatic bit accessible(int slot);
    return slot_phase[slot] == SLOT_ADDRESSED && slot_offsets_due[slot] <= cycle_count;
  endfunction

  // a done pulse from C for an illegal or lane-less slot, or from T for a store
  task automatic drive_done(bit from_tags);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      bit fits;
      fits = accessible(slot) && !slot_done[slot] &&
          (from_tags ? slot_entry[slot].op == OP_STORE && slot_entry[slot].lane_valid != '0 :
           slot_entry[slot].op == OP_ILLEGAL || slot_entry[slot].lane_valid == '0);
      if (fits) begin
        if (from_tags) begin
          tags_gather_done_valid_t = 1'b1;
          tags_gather_done_slot_t  = slot_t'(slot);
        end else begin
          coalesce_gather_done_valid_c = 1'b1;
          coalesce_gather_done_slot_c  = slot_t'(slot);
        end
        slot_done[slot] = 1'b1;
        slot_free_earliest[slot] = cycle_count + 2;
        return;
      end
    end
  endtask

  // next target of a load: its lowest unassigned lane and some of the others
  function automatic bit next_target(output target_t target);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (accessible(slot) && slot_entry[slot].op == OP_LOAD && slot_unassigned[slot] != '0) begin
        lanes_t lanes;
        lanes = slot_unassigned[slot] & lanes_t'($urandom);
        lanes = lanes | (slot_unassigned[slot] & (~slot_unassigned[slot] + 1'b1));
        target.slot = slot_t'(slot);
        target.lanes = lanes;
        slot_unassigned[slot] = slot_unassigned[slot] & ~lanes;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic drive_hit(target_t target, int location);
    data_request_t request;
    request = request_at(location);
    request.access = 1'b1;
    request.serve = 1'b1;
    request.target = target;
    request.words = lane_data_t'({$urandom, $urandom});
    tags_data_valid_d = 1'b1;
    tags_data_request_d = request;
    model_serve(target, array_line[location]);
  endtask

  task automatic drive_store_write(int location);
    data_request_t request;
    request = request_at(location);
    request.access = 1'b1;
    request.write = 1'b1;
    request.columns = lanes_t'($urandom) | lanes_t'(1 << $urandom_range(NUM_LANES - 1));
    for (int column = 0; column < NUM_LANES; column++) begin
      request.words[column] = $urandom;
      if (request.columns[column]) array_line[location][column] = request.words[column];
    end
    request.target = target_t'($urandom);
    tags_data_valid_d = 1'b1;
    tags_data_request_d = request;
  endtask

  // One step of a fill: the install with its first target, then one target per step. An
  // error install writes nothing and serves zero.
  task automatic drive_fill_step();
    data_request_t request;
    request = request_at(fill_location);
    request.serve = 1'b1;
    request.serve_words = 1'b1;
    request.words = fill_error ? '0 : fill_line;
    if (!fill_installed) begin
      request.access  = !fill_error;
      request.write   = 1'b1;
      request.columns = '1;
      if (!fill_error) begin
        array_line[fill_location] = fill_line;
        if (!(fill_location inside {known_location})) known_location.push_back(fill_location);
      end
      fill_installed = 1'b1;
    end
    request.target = fill_targets.pop_front();
    fill_data_valid_d = 1'b1;
    fill_data_request_d = request;
    model_serve(request.target, request.words);
  endtask

  task automatic start_fill(bit error);
    int count;
    count = $urandom_range(MSHR_TARGETS, 1);
    while (count > 0 && miss_targets.size() != 0) begin
      fill_targets.push_back(miss_targets.pop_front());
      count--;
    end
    fill_line = lane_data_t'({$urandom, $urandom, $urandom, $urandom});
    for (int word = 0; word < NUM_LANES; word++) fill_line[word] = $urandom;
    fill_error = error;
    fill_installed = 1'b0;
    fill_location = (known_location.size() < KNOWN_LINES || $urandom_range(3) == 0) ? int
        '($urandom_range(LOCATIONS - 1)) : known_location[$urandom_range(known_location.size()-1)];
    drive_fill_step();
  endtask

  // D: a fill step first, otherwise a hit, a miss, a store write or nothing
  task automatic drive_data(int fill_percent, bit allow_miss);
    target_t target;
    if (fill_targets.size() != 0) begin
      if ($urandom_range(99) < fill_percent) begin
        drive_fill_step();
        return;
      end
    end else if (miss_targets.size() != 0 && $urandom_range(99) < fill_percent) begin
      start_fill($urandom_range(9) == 0);
      return;
    end
    if ($urandom_range(4) == 0 && known_location.size() != 0) begin
      drive_store_write(known_location[$urandom_range(known_location.size()-1)]);
    end else if (next_target(target)) begin
      if (known_location.size() == 0 || (allow_miss && $urandom_range(3) == 0)) begin
        miss_targets.push_back(target);
      end else begin
        drive_hit(target, known_location[$urandom_range(known_location.size()-1)]);
      end
    end
  endtask

  task automatic random_cycle(int alloc_percent, int ready_percent, bit allow_alloc);
    int slot;
    writeback_ready = $urandom_range(99) < ready_percent;
    slot = free_slot();
    if (allow_alloc && slot >= 0 && $urandom_range(99) < alloc_percent) begin
      allocate(slot, random_op(), random_lanes(), $urandom_range(2));
    end
    drive_offsets();
    if ($urandom_range(2) == 0) drive_done(1'b0);
    if ($urandom_range(2) == 0) drive_done(1'b1);
    drive_data(60, 1'b1);
    cycle();
  endtask

  function automatic bit all_idle();
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (slot_phase[slot] != SLOT_IDLE) return 1'b0;
    end
    return records_expected.size() == 0;
  endfunction

  task automatic drain();
    int guard;
    guard = 0;
    while (!all_idle() && guard < 5000) begin
      random_cycle(0, 100, 1'b0);
      guard++;
    end
    expect_true(guard < 5000, "slots did not drain");
    repeat (3) cycle();
    expect_true(!gather_csr_busy && !writeback_valid, "gather busy after drain");
  endtask

  // a line installed by a fill, so that later hits read known data
  task automatic install_line(int location);
    int slot;
    target_t target;
    slot = free_slot();
    allocate(slot, OP_LOAD, lanes_t'(1), 0);
    cycle();
    drive_offsets();
    cycle();
    target.slot = slot_t'(slot);
    target.lanes = lanes_t'(1);
    slot_unassigned[slot] = '0;
    fill_targets.push_back(target);
    fill_line = '0;
    for (int word = 0; word < NUM_LANES; word++) fill_line[word] = $urandom;
    fill_error = 1'b0;
    fill_installed = 1'b0;
    fill_location = location;
    drive_fill_step();
    cycle();
  endtask

  // directed tests

  // From the D cycle of the last serve to writeback valid is three cycles (S, R, then the
  // register), for a fill install and for a hit.
  task automatic test_latency();
    int slot;
    int issue_cycle;
    target_t target;
    apply_reset();
    install_line(5);
    repeat (4) cycle();
    slot = free_slot();
    allocate(slot, OP_LOAD, '1, 0);
    cycle();
    drive_offsets();
    cycle();
    target.slot = slot_t'(slot);
    target.lanes = '1;
    slot_unassigned[slot] = '0;
    drive_hit(target, 5);
    issue_cycle = cycle_count;
    first_valid_cycle = -1;
    repeat (5) cycle();
    expect_true(first_valid_cycle == issue_cycle + 3, $sformatf(
                "hit returned %0d cycles after D", first_valid_cycle - issue_cycle));
    drain();
  endtask

  // completions every cycle return a record every cycle
  task automatic test_rate();
    localparam int STREAM = (NUM_SLOTS > 41) ? 40 : NUM_SLOTS - 1;
    int slots[$];
    apply_reset();
    install_line(9);
    for (int index = 0; index < STREAM; index++) begin
      int slot;
      slot = free_slot();
      allocate(slot, OP_LOAD, lanes_t'($urandom) | lanes_t'(1), 0);
      slots.push_back(slot);
      cycle();
      drive_offsets();
    end
    cycle();
    longest_return_run = 0;
    foreach (slots[index]) begin
      target_t target;
      target.slot = slot_t'(slots[index]);
      target.lanes = slot_unassigned[slots[index]];
      slot_unassigned[slots[index]] = '0;
      drive_hit(target, 9);
      cycle();
    end
    repeat (5) cycle();
    expect_true(longest_return_run >= STREAM, $sformatf(
                "longest run of returns %0d, expected %0d", longest_return_run, STREAM));
    drain();
  endtask

  // a load completing in S, a store done in T and an illegal done in C in one cycle
  task automatic test_three_completions();
    int load_slot;
    int store_slot;
    int illegal_slot;
    target_t target;
    apply_reset();
    install_line(3);
    load_slot = free_slot();
    allocate(load_slot, OP_LOAD, lanes_t'(6), 0);
    cycle();
    store_slot = free_slot();
    allocate(store_slot, OP_STORE, '1, 0);
    drive_offsets();
    cycle();
    illegal_slot = free_slot();
    allocate(illegal_slot, OP_ILLEGAL, lanes_t'(1), 0);
    drive_offsets();
    cycle();
    drive_offsets();
    cycle();
    target.slot = slot_t'(load_slot);
    target.lanes = lanes_t'(6);
    slot_unassigned[load_slot] = '0;
    drive_hit(target, 3);
    cycle();
    tags_gather_done_valid_t = 1'b1;
    tags_gather_done_slot_t = slot_t'(store_slot);
    slot_done[store_slot] = 1'b1;
    slot_free_earliest[store_slot] = cycle_count + 2;
    coalesce_gather_done_valid_c = 1'b1;
    coalesce_gather_done_slot_c = slot_t'(illegal_slot);
    slot_done[illegal_slot] = 1'b1;
    slot_free_earliest[illegal_slot] = cycle_count + 2;
    records_seen = 0;
    repeat (8) cycle();
    expect_true(records_seen == 3, $sformatf("%0d of three records returned", records_seen));
    drain();
  endtask

  // records held under backpressure, then released one per cycle
  task automatic test_backpressure();
    apply_reset();
    install_line(11);
    writeback_ready = 1'b0;
    for (int index = 0; index < 200; index++) random_cycle(50, 0, 1'b1);
    expect_true(writeback_valid, "no record waiting under backpressure");
    for (int index = 0; index < 200; index++) random_cycle(50, 30, 1'b1);
    drain();
  endtask

  task automatic test_random(int seed);
    void'($urandom(seed));
    apply_reset();
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      case ((index / 500) % 4)
        0: random_cycle(50, 100, 1'b1);
        1: random_cycle(80, 40, 1'b1);
        2: random_cycle(20, 90, 1'b1);
        default: random_cycle(90, 10, 1'b1);
      endcase
    end
    drain();
    expect_true(allocations > 500, "too little random traffic");
  endtask

  // reset in the middle of traffic, then an allocation in the first cycle after it
  task automatic test_reset_traffic();
    int slot;
    target_t target;
    void'($urandom(57));
    apply_reset();
    repeat (300) random_cycle(60, 50, 1'b1);
    #2;
    rst_n = 1'b0;
    clear_inputs();
    model_reset();
    @(posedge clk);
    #1;
    expect_true(!writeback_valid && !gather_csr_busy && !data_gather_serve_valid_s,
                "state survives reset");
    rst_n = 1'b1;
    slot  = 7;
    allocate(slot, OP_LOAD, lanes_t'(1), 0);
    drive_offsets();
    cycle();
    target.slot = slot_t'(slot);
    target.lanes = lanes_t'(1);
    slot_unassigned[slot] = '0;
    fill_targets.push_back(target);
    fill_line = '0;
    for (int word = 0; word < NUM_LANES; word++) fill_line[word] = $urandom;
    fill_error = 1'b0;
    fill_installed = 1'b0;
    fill_location = 0;
    known_location.delete();
    drive_fill_step();
    records_seen = 0;
    repeat (5) cycle();
    expect_true(records_seen == 1, "allocation after reset not returned");
    repeat (300) random_cycle(60, 50, 1'b1);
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
    allocations = 0;
    records_seen = 0;
    known_location.delete();
  endtask

  task automatic end_test();
    if (checks_failed == 0 && checks_passed != 0) begin
      tests_passed++;
    end else begin
      tests_failed++;
    end
    $display("%s: %0d checks, %0d mismatches, %0d records", test_name,
             checks_passed + checks_failed, checks_failed, records_seen);
  endtask

  initial begin
    tests_passed = 0;
    tests_failed = 0;
    cycle_count = 0;
    checking = 1'b1;
    rst_n = 1'b0;
    model_reset();
    clear_inputs();
    if (!$value$plusargs("TEST=%s", selected_test)) selected_test = "";

    if (wanted("latency")) begin
      begin_test("latency");
      test_latency();
      end_test();
    end
    if (wanted("rate")) begin
      begin_test("rate");
      test_rate();
      end_test();
    end
    if (wanted("three_completions")) begin
      begin_test("three_completions");
      test_three_completions();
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
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
