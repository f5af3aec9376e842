module tb_gzws_lsu_core
  import gzws_pkg::*;
  import gzws_lsu_pkg::*;
#(
    parameter int NUM_WARPS = BUILD_R.num_warps,
    parameter int WARP_WIDTH = BUILD_R.warp_width,
    parameter int NUM_LANES = BUILD_R.num_lanes,
    parameter int NUM_REGS = BUILD_R.num_regs,
    parameter int L1_SETS = 16,
    parameter int L1_WAYS = 2,
    parameter int NUM_MSHRS = 4,
    parameter int MSHR_TARGETS = 4,
    parameter int NUM_SLOTS = 64,
    parameter int MEM_QUEUE_DEPTH = 2,
    `include "gzws_types.svh",
    `include "gzws_lsu_types.svh"
);

  // helpers take int values and use their low bits, and the bound checkers sample rst_n
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off SYNCASYNCNET */

  localparam int DRAIN_LIMIT = 20000;
  localparam longint WATCHDOG_LIMIT = 200000;
  localparam int HIT_LATENCY = 3;

  logic          clk;
  logic          rst_n;

  // T input
  logic          coalesce_tags_valid_c;
  access_t       coalesce_tags_access_c;
  logic          tags_coalesce_ready;

  // tags
  logic          tags_mshr_alloc_valid_t;
  mshr_alloc_t   tags_mshr_alloc_t;
  logic          tags_mshr_merge_valid_t;
  mshr_t         tags_mshr_merge_index_t;
  target_t       tags_mshr_merge_target_t;
  logic          tags_mshr_no_install_valid_t;
  mshr_t         tags_mshr_no_install_index_t;
  logic          tags_memq_push_valid_t;
  mem_request_t  tags_memq_push_t;
  logic          tags_gather_done_valid_t;
  slot_t         tags_gather_done_slot_t;
  logic          tags_data_valid_d;
  data_request_t tags_data_request_d;
  outcome_e      tags_csr_outcome;

  // MSHR file
  logic          mshr_tags_free_valid;
  mshr_t         mshr_tags_free_index;
  logic          mshr_fill_waiting;
  line_t         mshr_fill_line;
  way_t          mshr_fill_way;
  logic          mshr_fill_no_install;
  target_count_t mshr_fill_count;
  target_t       mshr_fill_target;
  logic          mshr_csr_busy;

  // fill
  mshr_t         fill_mshr_index;
  target_index_t fill_mshr_target_index;
  logic          fill_mshr_install_valid;
  logic          fill_mshr_release_valid;
  logic          fill_tags_install_valid;
  set_t          fill_tags_install_set;
  way_t          fill_tags_install_way;
  line_t         fill_tags_install_line;
  logic          fill_tags_install_keep;
  logic          fill_tags_d_hold;
  logic          fill_data_valid_d;
  data_request_t fill_data_request_d;
  logic          fill_memq_ack_valid;
  logic          fill_memq_ack_error;
  logic          fill_csr_read_error;
  line_t         fill_csr_error_line;
  logic          fill_csr_protocol_error;
  logic          fill_csr_busy;

  // data array, request queue and memory port
  logic          data_gather_serve_valid_s;
  serve_t        data_gather_serve_s;
  logic          memq_tags_space;
  logic          memq_csr_write_error;
  logic          memq_csr_protocol_error;
  logic          memq_csr_busy;
  logic          mem_request_valid;
  logic          mem_request_ready;
  mem_request_t  mem_request;
  logic          mem_response_valid;
  logic          mem_response_ready;
  mem_response_t mem_response;
  logic          csr_tags_invalidate;

  gzws_lsu_tags #(
      .NUM_WARPS   (NUM_WARPS),
      .WARP_WIDTH  (WARP_WIDTH),
      .NUM_LANES   (NUM_LANES),
      .NUM_REGS    (NUM_REGS),
      .L1_SETS     (L1_SETS),
      .L1_WAYS     (L1_WAYS),
      .NUM_MSHRS   (NUM_MSHRS),
      .MSHR_TARGETS(MSHR_TARGETS),
      .NUM_SLOTS   (NUM_SLOTS)
  ) u_tags (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .coalesce_tags_valid_c       (coalesce_tags_valid_c),
      .coalesce_tags_access_c      (coalesce_tags_access_c),
      .tags_coalesce_ready         (tags_coalesce_ready),
      .mshr_tags_free_valid        (mshr_tags_free_valid),
      .mshr_tags_free_index        (mshr_tags_free_index),
      .tags_mshr_alloc_valid_t     (tags_mshr_alloc_valid_t),
      .tags_mshr_alloc_t           (tags_mshr_alloc_t),
      .tags_mshr_merge_valid_t     (tags_mshr_merge_valid_t),
      .tags_mshr_merge_index_t     (tags_mshr_merge_index_t),
      .tags_mshr_merge_target_t    (tags_mshr_merge_target_t),
      .tags_mshr_no_install_valid_t(tags_mshr_no_install_valid_t),
      .tags_mshr_no_install_index_t(tags_mshr_no_install_index_t),
      .memq_tags_space             (memq_tags_space),
      .tags_memq_push_valid_t      (tags_memq_push_valid_t),
      .tags_memq_push_t            (tags_memq_push_t),
      .fill_tags_install_valid     (fill_tags_install_valid),
      .fill_tags_install_set       (fill_tags_install_set),
      .fill_tags_install_way       (fill_tags_install_way),
      .fill_tags_install_line      (fill_tags_install_line),
      .fill_tags_install_keep      (fill_tags_install_keep),
      .fill_tags_d_hold            (fill_tags_d_hold),
      .tags_data_valid_d           (tags_data_valid_d),
      .tags_data_request_d         (tags_data_request_d),
      .tags_gather_done_valid_t    (tags_gather_done_valid_t),
      .tags_gather_done_slot_t     (tags_gather_done_slot_t),
      .csr_tags_invalidate         (csr_tags_invalidate),
      .tags_csr_outcome            (tags_csr_outcome)
  );

  gzws_lsu_mshr #(
      .NUM_WARPS   (NUM_WARPS),
      .WARP_WIDTH  (WARP_WIDTH),
      .NUM_LANES   (NUM_LANES),
      .NUM_REGS    (NUM_REGS),
      .L1_SETS     (L1_SETS),
      .L1_WAYS     (L1_WAYS),
      .NUM_MSHRS   (NUM_MSHRS),
      .MSHR_TARGETS(MSHR_TARGETS),
      .NUM_SLOTS   (NUM_SLOTS)
  ) u_mshr (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .mshr_tags_free_valid        (mshr_tags_free_valid),
      .mshr_tags_free_index        (mshr_tags_free_index),
      .tags_mshr_alloc_valid_t     (tags_mshr_alloc_valid_t),
      .tags_mshr_alloc_t           (tags_mshr_alloc_t),
      .tags_mshr_merge_valid_t     (tags_mshr_merge_valid_t),
      .tags_mshr_merge_index_t     (tags_mshr_merge_index_t),
      .tags_mshr_merge_target_t    (tags_mshr_merge_target_t),
      .tags_mshr_no_install_valid_t(tags_mshr_no_install_valid_t),
      .tags_mshr_no_install_index_t(tags_mshr_no_install_index_t),
      .mem_request_valid           (mem_request_valid),
      .mem_request_ready           (mem_request_ready),
      .mem_request                 (mem_request),
      .fill_mshr_index             (fill_mshr_index),
      .fill_mshr_target_index      (fill_mshr_target_index),
      .fill_mshr_install_valid     (fill_mshr_install_valid),
      .fill_mshr_release_valid     (fill_mshr_release_valid),
      .mshr_fill_waiting           (mshr_fill_waiting),
      .mshr_fill_line              (mshr_fill_line),
      .mshr_fill_way               (mshr_fill_way),
      .mshr_fill_no_install        (mshr_fill_no_install),
      .mshr_fill_count             (mshr_fill_count),
      .mshr_fill_target            (mshr_fill_target),
      .mshr_csr_busy               (mshr_csr_busy)
  );

  gzws_lsu_fill #(
      .NUM_WARPS   (NUM_WARPS),
      .WARP_WIDTH  (WARP_WIDTH),
      .NUM_LANES   (NUM_LANES),
      .NUM_REGS    (NUM_REGS),
      .L1_SETS     (L1_SETS),
      .L1_WAYS     (L1_WAYS),
      .NUM_MSHRS   (NUM_MSHRS),
      .MSHR_TARGETS(MSHR_TARGETS),
      .NUM_SLOTS   (NUM_SLOTS)
  ) u_fill (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mem_response_valid     (mem_response_valid),
      .mem_response_ready     (mem_response_ready),
      .mem_response           (mem_response),
      .fill_mshr_index        (fill_mshr_index),
      .fill_mshr_target_index (fill_mshr_target_index),
      .fill_mshr_install_valid(fill_mshr_install_valid),
      .fill_mshr_release_valid(fill_mshr_release_valid),
      .mshr_fill_waiting      (mshr_fill_waiting),
      .mshr_fill_line         (mshr_fill_line),
      .mshr_fill_way          (mshr_fill_way),
      .mshr_fill_no_install   (mshr_fill_no_install),
      .mshr_fill_count        (mshr_fill_count),
      .mshr_fill_target       (mshr_fill_target),
      .fill_tags_install_valid(fill_tags_install_valid),
      .fill_tags_install_set  (fill_tags_install_set),
      .fill_tags_install_way  (fill_tags_install_way),
      .fill_tags_install_line (fill_tags_install_line),
      .fill_tags_install_keep (fill_tags_install_keep),
      .fill_tags_d_hold       (fill_tags_d_hold),
      .fill_data_valid_d      (fill_data_valid_d),
      .fill_data_request_d    (fill_data_request_d),
      .fill_memq_ack_valid    (fill_memq_ack_valid),
      .fill_memq_ack_error    (fill_memq_ack_error),
      .fill_csr_read_error    (fill_csr_read_error),
      .fill_csr_error_line    (fill_csr_error_line),
      .fill_csr_protocol_error(fill_csr_protocol_error),
      .fill_csr_busy          (fill_csr_busy)
  );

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
  ) u_memq (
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

  // reference state

  typedef struct {
    lanes_t     lanes;
    line_t      line;
    lane_data_t data;
    bit         error_allowed;
    longint     pushed;
  } load_record_t;

  typedef struct {
    mem_response_t response;
    line_t         line;
    longint        due;
  } response_record_t;

  // memory as the memory side holds it, and memory in the order T takes accesses
  lane_data_t       memory_data           [line_t];
  lane_data_t       program_data          [line_t];

  // loads waiting for their serve and stores waiting for their done, by slot
  load_record_t     loads                 [int]    [$];
  bit               last_pushed           [int];
  bit               slot_is_store         [int];
  int               free_slots            [     $];
  longint           error_until           [line_t];

  // memory side
  response_record_t responses             [     $];
  bit               presenting;
  response_record_t presented;
  bit               hold_valid;
  line_t            hold_line;
  int               latency_min;
  int               latency_max;
  int               request_ready_percent;
  int               read_error_percent;
  int               ack_error_percent;

  // counts
  longint           cycle_count;
  int               outcome_counts        [    16];
  int               read_errors_sent;
  int               read_errors_seen;
  int               write_errors_sent;
  int               write_errors_seen;
  int               protocol_errors_seen;
  int               serves_seen;
  int               latency_checked;
  int               latency_wrong;
  bit               latency_tracking;

  bit               checking;
  int               checks_passed;
  int               checks_failed;
  string            test_name;

  function automatic void expect_true(bit condition, string what);
    if (condition) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (checks_failed <= 20) $display("%0t %s: %s", $time, test_name, what);
    end
  endfunction

  // initial contents, different in every word and never zero
  function automatic lane_data_t initial_line(line_t line);
    lane_data_t words;
    for (int word = 0; word < NUM_LANES; word++) begin
      words[word] = {line[23:0], 8'(word)} ^ 32'h8000_0001;
    end
    return words;
  endfunction

  function automatic lane_data_t memory_line(line_t line);
    if (!memory_data.exists(line)) memory_data[line] = initial_line(line);
    return memory_data[line];
  endfunction

  function automatic lane_data_t program_line(line_t line);
    if (!program_data.exists(line)) program_data[line] = initial_line(line);
    return program_data[line];
  endfunction

  function automatic lane_data_t merge_words(lane_data_t old_words, lanes_t mask,
                                             lane_data_t words);
    for (int word = 0; word < NUM_LANES; word++) begin
      if (mask[word]) old_words[word] = words[word];
    end
    return old_words;
  endfunction

  function automatic void models_reset();
    loads.delete();
    last_pushed.delete();
    slot_is_store.delete();
    error_until.delete();
    free_slots.delete();
    for (int slot = 0; slot < NUM_SLOTS; slot++) free_slots.push_back(slot);
    responses.delete();
    presenting = 1'b0;
    hold_valid = 1'b0;
  endfunction

  function automatic void release_slot(int slot);
    loads.delete(slot);
    last_pushed.delete(slot);
    slot_is_store.delete(slot);
    free_slots.push_back(slot);
  endfunction

  // observation at the falling edge, when the inputs of the cycle are settled

  function automatic void observe_push(access_t access);
    load_record_t record;
    int slot;
    slot = int'(access.slot);
    if (access.write) begin
      program_data[access.line] =
          merge_words(program_line(access.line), access.word_mask, access.words);
      if (access.last) last_pushed[slot] = 1'b1;
      return;
    end
    record.lanes = access.lanes;
    record.line = access.line;
    record.data = program_line(access.line);
    record.error_allowed = error_until.exists(access.line) &&
        error_until[access.line] >= cycle_count;
    record.pushed = cycle_count;
    loads[slot].push_back(record);
    if (access.last) last_pushed[slot] = 1'b1;
  endfunction

  function automatic void observe_serve(serve_t serve);
    int slot;
    int found;
    load_record_t record;
    slot  = int'(serve.target.slot);
    found = -1;
    serves_seen++;
    if (loads.exists(slot)) begin
      foreach (loads[slot][index]) begin
        if (found < 0 && loads[slot][index].lanes == serve.target.lanes) found = index;
      end
    end
    expect_true(found >= 0, $sformatf(
                "serve of slot %0d lanes %h not waited for", slot, serve.target.lanes));
    if (found < 0) return;
    record = loads[slot][found];
    loads[slot].delete(found);
    if (record.error_allowed && serve.line_data == '0) begin
      checks_passed++;
    end else begin
      expect_true(
          serve.line_data == record.data, $sformatf(
          "slot %0d line %h served %h, expected %h", slot, record.line, serve.line_data, record.data
          ));
    end
    if (latency_tracking) begin
      latency_checked++;
      if (cycle_count - record.pushed != longint'(HIT_LATENCY)) latency_wrong++;
    end
    if (loads[slot].size() == 0 && last_pushed.exists(slot)) release_slot(slot);
  endfunction

  function automatic void observe_done(slot_t done_slot);
    int slot;
    slot = int'(done_slot);
    expect_true(slot_is_store.exists(slot) && last_pushed.exists(slot), $sformatf(
                "done for slot %0d without its last store access", slot));
    release_slot(slot);
  endfunction

  function automatic int latency();
    return $urandom_range(latency_max, latency_min);
  endfunction

  // the memory performs requests in the order it accepts them
  function automatic void observe_request(mem_request_t request);
    response_record_t record;
    record.response = '0;
    record.line = request.line;
    record.due = cycle_count + longint'(latency());
    record.response.write = request.write;
    if (request.write) begin
      memory_data[request.line] =
          merge_words(memory_line(request.line), request.word_mask, request.data);
      record.response.error = $urandom_range(99) < ack_error_percent;
      if (record.response.error) write_errors_sent++;
    end else begin
      record.response.mshr = request.mshr;
      record.response.error = $urandom_range(99) < read_error_percent;
      record.response.data = record.response.error ? lane_data_t'({$urandom, $urandom}) :
          memory_line(request.line);
    end
    responses.push_back(record);
  endfunction

  // A read answered with an error serves zero to the loads waiting on its line, and to
  // loads that merge before the install a few cycles later.
  function automatic void observe_response(response_record_t record);
    if (record.response.write || !record.response.error) return;
    read_errors_sent++;
    error_until[record.line] = cycle_count + 4;
    foreach (loads[slot]) begin
      foreach (loads[slot][index]) begin
        if (loads[slot][index].line == record.line) loads[slot][index].error_allowed = 1'b1;
      end
    end
  endfunction

  task automatic observe_cycle();
    if (rst_n && checking) begin
      cycle_count++;
      if (coalesce_tags_valid_c && tags_coalesce_ready) observe_push(coalesce_tags_access_c);
      if (data_gather_serve_valid_s) observe_serve(data_gather_serve_s);
      if (tags_gather_done_valid_t) observe_done(tags_gather_done_slot_t);
      outcome_counts[int'(tags_csr_outcome)]++;
      if (mem_request_valid && mem_request_ready) observe_request(mem_request);
      if (mem_response_valid && mem_response_ready && presenting) begin
        observe_response(presented);
        presenting = 1'b0;
      end
      if (fill_csr_read_error) read_errors_seen++;
      if (memq_csr_write_error) write_errors_seen++;
      if (fill_csr_protocol_error || memq_csr_protocol_error) protocol_errors_seen++;
    end
  endtask

  always @(negedge clk) observe_cycle();

  // A task that waits on a handshake forever is ended here, at about eight times the
  // length of a full run, because a hang is otherwise caught only by the wall clock.
  longint clock_count;

  always @(posedge clk) begin
    clock_count++;
    if (clock_count == WATCHDOG_LIMIT) begin
      $fatal(1, "watchdog: %0d cycles, stopped in test %s", clock_count, test_name);
    end
  end

  // memory side, driven after the rising edge

  function automatic bit eligible(response_record_t record);
    return record.due <= cycle_count &&
        !(hold_valid && !record.response.write && record.line == hold_line);
  endfunction

  task automatic drive_memory();
    int choices[$];
    int pick;
    mem_request_ready = $urandom_range(99) < request_ready_percent;
    if (!presenting) begin
      choices.delete();
      foreach (responses[index]) begin
        if (eligible(responses[index])) choices.push_back(index);
      end
      if (choices.size() != 0) begin
        pick = choices[$urandom_range(choices.size()-1)];
        presented = responses[pick];
        responses.delete(pick);
        presenting = 1'b1;
      end
    end
    mem_response_valid = presenting;
    mem_response = presenting ? presented.response : '0;
  endtask

  always @(posedge clk) begin
    #1;
    drive_memory();
  end

  // stimulus

  task automatic cycle();
    @(posedge clk);
    #2;
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    coalesce_tags_valid_c = 1'b0;
    coalesce_tags_access_c = '0;
    csr_tags_invalidate = 1'b0;
    models_reset();
    // the memory keeps what it performed, and writes still queued in the unit are lost
    program_data = memory_data;
    repeat (2) @(posedge clk);
    #2;
    rst_n = 1'b1;
  endtask

  task automatic send(access_t access);
    coalesce_tags_valid_c  = 1'b1;
    coalesce_tags_access_c = access;
    do @(negedge clk); while (!tags_coalesce_ready);
    @(posedge clk);
    #2;
    coalesce_tags_valid_c = 1'b0;
  endtask

  task automatic take_slot(output int slot);
    while (free_slots.size() == 0) cycle();
    slot = free_slots.pop_front();
  endtask

  function automatic line_t make_line(int tag, int set);
    return line_t'(tag * L1_SETS + set);
  endfunction

  function automatic access_t make_access(int slot, bit store, line_t line, lanes_t lanes,
                                          bit last);
    access_t access;
    access = '0;
    access.slot = slot_t'(slot);
    access.write = store;
    access.last = last;
    access.line = line;
    access.lanes = lanes;
    if (store) begin
      access.word_mask = lanes_t'($urandom) | lanes_t'(1 << $urandom_range(NUM_LANES - 1));
      for (int word = 0; word < NUM_LANES; word++) begin
        if (access.word_mask[word]) access.words[word] = $urandom;
      end
    end
    return access;
  endfunction

  // one sub-warp of one to three line accesses on disjoint, non-empty lane groups
  task automatic send_subwarp(bit store, line_t lines[$]);
    int slot;
    int lane_group[NUM_LANES];
    int order[$];
    lanes_t groups[$];
    take_slot(slot);
    slot_is_store[slot] = store;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      order.push_back(lane);
      lane_group[lane] = $urandom_range(lines.size());
    end
    order.shuffle();
    for (int index = 0; index < lines.size(); index++) lane_group[order[index]] = index;
    for (int index = 0; index < lines.size(); index++) begin
      lanes_t group;
      group = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) group[lane] = lane_group[lane] == index;
      groups.push_back(group);
    end
    for (int index = 0; index < lines.size(); index++) begin
      send(make_access(slot, store, lines[index], groups[index], index == lines.size() - 1));
    end
  endtask

  task automatic send_one(bit store, line_t line);
    line_t lines[$];
    lines.push_back(line);
    send_subwarp(store, lines);
  endtask

  // a line from a few tags over a few sets, so that accesses meet often
  function automatic line_t pool_line(int tags, int sets);
    return make_line($urandom_range(tags - 1), $urandom_range(sets - 1));
  endfunction

  task automatic random_traffic(int subwarps, int store_percent, int gap_percent, int tags,
                                int sets);
    for (int index = 0; index < subwarps; index++) begin
      line_t lines[$];
      int count;
      count = $urandom_range(9) < 7 ? 1 : $urandom_range(3, 2);
      while (lines.size() < count) begin
        line_t line;
        line = pool_line(tags, sets);
        if (!(line inside {lines})) lines.push_back(line);
      end
      send_subwarp($urandom_range(99) < store_percent, lines);
      while ($urandom_range(99) < gap_percent) cycle();
    end
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while ((free_slots.size() != NUM_SLOTS || responses.size() != 0 || presenting ||
            memq_csr_busy || fill_csr_busy || mshr_csr_busy) && guard < DRAIN_LIMIT) begin
      cycle();
      guard++;
    end
    expect_true(guard < DRAIN_LIMIT, $sformatf(
                "no progress: %0d slots busy, %0d responses owed",
                NUM_SLOTS - free_slots.size(),
                responses.size()
                ));
    cycle();
    foreach (program_data[line]) begin
      expect_true(memory_line(line) == program_data[line], $sformatf(
                  "memory of line %h differs from program order", line));
    end
  endtask

  task automatic memory_defaults();
    latency_min = 1;
    latency_max = 40;
    request_ready_percent = 80;
    read_error_percent = 0;
    ack_error_percent = 0;
  endtask

  // tests

  task automatic test_random(int seed, int store_percent, int gap_percent, int tags, int sets);
    void'($urandom(seed));
    memory_defaults();
    apply_reset();
    random_traffic(1500, store_percent, gap_percent, tags, sets);
    drain();
  endtask

  task automatic test_errors();
    void'($urandom(7));
    memory_defaults();
    read_error_percent = 15;
    ack_error_percent  = 10;
    apply_reset();
    random_traffic(1200, 40, 10, 3, 4);
    drain();
    expect_true(read_errors_seen == read_errors_sent && read_errors_sent != 0, $sformatf(
                "%0d read errors reported of %0d", read_errors_seen, read_errors_sent));
    expect_true(write_errors_seen == write_errors_sent && write_errors_sent != 0, $sformatf(
                "%0d write errors reported of %0d", write_errors_seen, write_errors_sent));
  endtask

  // a response for an entry that is not waiting, and an acknowledge with none owed
  task automatic test_stray();
    response_record_t record;
    memory_defaults();
    apply_reset();
    send_one(1'b0, make_line(1, 1));
    drain();
    record = '{response: '0, line: make_line(1, 1), due: 0};
    record.response.mshr = mshr_t'(1);
    responses.push_back(record);
    repeat (6) cycle();
    record.response.write = 1'b1;
    responses.push_back(record);
    repeat (6) cycle();
    expect_true(protocol_errors_seen == 2, $sformatf(
                "%0d protocol errors for two stray responses", protocol_errors_seen));
    send_one(1'b0, make_line(1, 1));
    send_one(1'b0, make_line(2, 1));
    drain();
  endtask

  // A stream of hits goes through T one access per cycle and is served three cycles after
  // it enters the buffer before T.
  task automatic test_hit_stream();
    int hits_before;
    memory_defaults();
    request_ready_percent = 100;
    apply_reset();
    for (int set = 0; set < 4; set++) send_one(1'b0, make_line(0, set));
    drain();
    hits_before = outcome_counts[int'(OUTCOME_LOAD_HIT)];
    latency_checked = 0;
    latency_wrong = 0;
    latency_tracking = 1'b1;
    for (int index = 0; index < 48; index++) send_one(1'b0, make_line(0, index % 4));
    drain();
    latency_tracking = 1'b0;
    expect_true(outcome_counts[int'(OUTCOME_LOAD_HIT)] - hits_before == 48, "hit stream missed");
    expect_true(
        latency_checked >= 48 && latency_wrong == 0, $sformatf(
        "%0d of %0d hits not served in %0d cycles", latency_wrong, latency_checked, HIT_LATENCY));
  endtask

  // Finding C1: a store hit and a load hit stream on line B of one set while the fill of
  // line A of the same set is released k cycles after the first store.
  task automatic test_install_meets_hits(int delay);
    line_t line_a;
    line_t line_b;
    line_a = make_line(1, 3);
    line_b = make_line(2, 3);
    memory_defaults();
    latency_min = 1;
    latency_max = 1;
    request_ready_percent = 100;
    apply_reset();
    hold_valid = 1'b1;
    hold_line  = line_a;
    send_one(1'b0, line_a);
    send_one(1'b0, line_b);
    while (loads.size() != 1) cycle();
    repeat (4) cycle();
    for (int index = 0; index < 16; index++) begin
      send_one(index % 2 == 0, line_b);
      if (index == 0) begin
        fork
          begin
            repeat (delay) @(posedge clk);
            hold_valid = 1'b0;
          end
        join_none
      end
    end
    drain();
  endtask

  // Findings C2 to C5: a store and a load to line A meet the fill of a load of A, with the
  // response released at an offset from the store; a negative offset releases it after the
  // store, so the write is acknowledged first. A load after the drain reads the store.
  task automatic test_store_meets_fill(int offset);
    line_t line_a;
    line_a = make_line(1, 5);
    memory_defaults();
    latency_min = 0;
    latency_max = 0;
    request_ready_percent = 100;
    apply_reset();
    hold_valid = 1'b1;
    hold_line  = line_a;
    send_one(1'b0, line_a);
    repeat (6) cycle();
    if (offset >= 0) begin
      hold_valid = 1'b0;
      repeat (offset) cycle();
      send_one(1'b1, line_a);
      send_one(1'b0, line_a);
    end else begin
      send_one(1'b1, line_a);
      send_one(1'b0, line_a);
      repeat (-offset) cycle();
      hold_valid = 1'b0;
    end
    drain();
    send_one(1'b0, line_a);
    send_one(1'b0, line_a);
    drain();
  endtask

  // Finding C4: the load behind a store to a pending line waits for the fill and misses.
  task automatic test_no_install_wait();
    line_t line_a;
    int waits_before;
    int misses_before;
    line_a = make_line(3, 7);
    memory_defaults();
    request_ready_percent = 100;
    latency_min = 2;
    latency_max = 2;
    apply_reset();
    hold_valid = 1'b1;
    hold_line  = line_a;
    send_one(1'b0, line_a);
    send_one(1'b1, line_a);
    waits_before  = outcome_counts[int'(OUTCOME_STALL_NO_INSTALL)];
    misses_before = outcome_counts[int'(OUTCOME_LOAD_MISS)];
    send_one(1'b0, line_a);
    repeat (50) cycle();
    hold_valid = 1'b0;
    drain();
    expect_true(outcome_counts[int'(OUTCOME_STALL_NO_INSTALL)] - waits_before >= 40,
                "load behind the store did not wait for the fill");
    expect_true(outcome_counts[int'(OUTCOME_LOAD_MISS)] - misses_before == 1,
                "load behind the store did not miss after the fill");
  endtask

  // invalidation when idle, after which every line misses again
  task automatic test_invalidate();
    int misses_before;
    memory_defaults();
    apply_reset();
    for (int set = 0; set < 4; set++) send_one(1'b0, make_line(1, set));
    send_one(1'b1, make_line(1, 2));
    drain();
    csr_tags_invalidate = 1'b1;
    cycle();
    csr_tags_invalidate = 1'b0;
    misses_before = outcome_counts[int'(OUTCOME_LOAD_MISS)];
    for (int set = 0; set < 4; set++) send_one(1'b0, make_line(1, set));
    drain();
    expect_true(outcome_counts[int'(OUTCOME_LOAD_MISS)] - misses_before == 4,
                "a line stayed valid after the invalidation");
  endtask

  // reset in mid-traffic, then an access offered in the first cycle after reset
  task automatic test_reset_traffic();
    void'($urandom(23));
    memory_defaults();
    apply_reset();
    fork
      random_traffic(100000, 40, 5, 3, 4);
      repeat (700) @(posedge clk);
    join_any
    disable fork;
    #1;
    apply_reset();
    #1;
    fork
      send_one(1'b0, make_line(2, 2));
      begin
        @(negedge clk);
        expect_true(coalesce_tags_valid_c && !tags_coalesce_ready && !mem_response_ready,
                    "ready in the first cycle after reset");
      end
    join
    random_traffic(400, 40, 5, 3, 4);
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
    read_errors_sent = 0;
    read_errors_seen = 0;
    write_errors_sent = 0;
    write_errors_seen = 0;
    protocol_errors_seen = 0;
    serves_seen = 0;
  endtask

  task automatic end_test();
    if (checks_failed == 0 && checks_passed != 0) begin
      tests_passed++;
    end else begin
      tests_failed++;
    end
    $display("%s: %0d checks, %0d mismatches, %0d serves", test_name,
             checks_passed + checks_failed, checks_failed, serves_seen);
  endtask

  initial begin
    tests_passed = 0;
    tests_failed = 0;
    checking = 1'b1;
    cycle_count = 0;
    clock_count = 0;
    latency_tracking = 1'b0;
    for (int outcome = 0; outcome < 16; outcome++) outcome_counts[outcome] = 0;
    memory_defaults();
    mem_request_ready = 1'b0;
    mem_response_valid = 1'b0;
    mem_response = '0;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    models_reset();
    if (!$value$plusargs("TEST=%s", selected_test)) selected_test = "";

    for (int seed = 1; seed <= 3; seed++) begin
      if (wanted($sformatf("random_%0d", seed))) begin
        begin_test($sformatf("random_%0d", seed));
        test_random(seed, 20 + 15 * seed, 10 * (seed - 1), 2 + seed, 2 + seed);
        end_test();
      end
    end
    if (wanted("errors")) begin
      begin_test("errors");
      test_errors();
      end_test();
    end
    if (wanted("stray")) begin
      begin_test("stray");
      test_stray();
      end_test();
    end
    if (wanted("hit_stream")) begin
      begin_test("hit_stream");
      test_hit_stream();
      end_test();
    end
    for (int delay = 0; delay <= 10; delay++) begin
      if (wanted($sformatf("install_hits_%0d", delay))) begin
        begin_test($sformatf("install_hits_%0d", delay));
        test_install_meets_hits(delay);
        end_test();
      end
    end
    for (int offset = -6; offset <= 10; offset++) begin
      if (wanted($sformatf("store_fill_%0d", offset))) begin
        begin_test($sformatf("store_fill_%0d", offset));
        test_store_meets_fill(offset);
        end_test();
      end
    end
    if (wanted("no_install_wait")) begin
      begin_test("no_install_wait");
      test_no_install_wait();
      end_test();
    end
    if (wanted("invalidate")) begin
      begin_test("invalidate");
      test_invalidate();
      end_test();
    end
    if (wanted("reset_traffic")) begin
      begin_test("reset_traffic");
      test_reset_traffic();
      end_test();
    end

    for (int outcome = 0; outcome <= int'(OUTCOME_STALL_QUEUE); outcome++) begin
      $display("outcome %s: %0d cycles", outcome_e'(outcome), outcome_counts[outcome]);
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

bind tb_gzws_lsu_core gzws_lsu_tags_checker #(
    .NUM_WARPS   (NUM_WARPS),
    .WARP_WIDTH  (WARP_WIDTH),
    .NUM_LANES   (NUM_LANES),
    .NUM_REGS    (NUM_REGS),
    .L1_SETS     (L1_SETS),
    .L1_WAYS     (L1_WAYS),
    .NUM_MSHRS   (NUM_MSHRS),
    .MSHR_TARGETS(MSHR_TARGETS),
    .NUM_SLOTS   (NUM_SLOTS)
) u_tags_checker (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .coalesce_tags_valid_c       (coalesce_tags_valid_c),
    .coalesce_tags_access_c      (coalesce_tags_access_c),
    .tags_coalesce_ready         (tags_coalesce_ready),
    .buffer_count                (u_tags.buffer_count_q),
    .buffer_pop                  (u_tags.buffer_pop),
    .lookup_access               (u_tags.lookup_access_t),
    .hit_valid                   (u_tags.hit_valid_t),
    .hit_pending                 (u_tags.hit_pending_t),
    .match_no_install            (u_tags.match_no_install_t),
    .install_line                (u_tags.install_line_t),
    .tags_csr_outcome            (tags_csr_outcome),
    .mshr_tags_free_valid        (mshr_tags_free_valid),
    .tags_mshr_alloc_valid_t     (tags_mshr_alloc_valid_t),
    .tags_mshr_merge_valid_t     (tags_mshr_merge_valid_t),
    .tags_mshr_no_install_valid_t(tags_mshr_no_install_valid_t),
    .memq_tags_space             (memq_tags_space),
    .tags_memq_push_valid_t      (tags_memq_push_valid_t),
    .tags_memq_push_t            (tags_memq_push_t),
    .tags_gather_done_valid_t    (tags_gather_done_valid_t),
    .fill_tags_install_valid     (fill_tags_install_valid),
    .fill_tags_install_set       (fill_tags_install_set),
    .fill_tags_install_way       (fill_tags_install_way),
    .fill_tags_install_line      (fill_tags_install_line),
    .fill_tags_d_hold            (fill_tags_d_hold),
    .tags_data_valid_d           (tags_data_valid_d),
    .tags_data_request_d         (tags_data_request_d),
    .fill_data_valid_d           (fill_data_valid_d),
    .csr_tags_invalidate         (csr_tags_invalidate),
    .way_state                   (u_tags.state_q),
    .way_tag                     (u_tags.tag_q)
);

bind tb_gzws_lsu_core gzws_lsu_mshr_checker #(
    .NUM_WARPS   (NUM_WARPS),
    .WARP_WIDTH  (WARP_WIDTH),
    .NUM_LANES   (NUM_LANES),
    .NUM_REGS    (NUM_REGS),
    .L1_SETS     (L1_SETS),
    .L1_WAYS     (L1_WAYS),
    .NUM_MSHRS   (NUM_MSHRS),
    .MSHR_TARGETS(MSHR_TARGETS),
    .NUM_SLOTS   (NUM_SLOTS)
) u_mshr_checker (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .mshr_tags_free_valid        (mshr_tags_free_valid),
    .mshr_tags_free_index        (mshr_tags_free_index),
    .tags_mshr_alloc_valid_t     (tags_mshr_alloc_valid_t),
    .tags_mshr_alloc_t           (tags_mshr_alloc_t),
    .tags_mshr_merge_valid_t     (tags_mshr_merge_valid_t),
    .tags_mshr_merge_index_t     (tags_mshr_merge_index_t),
    .tags_mshr_no_install_valid_t(tags_mshr_no_install_valid_t),
    .tags_mshr_no_install_index_t(tags_mshr_no_install_index_t),
    .fill_mshr_index             (fill_mshr_index),
    .fill_mshr_target_index      (fill_mshr_target_index),
    .fill_mshr_install_valid     (fill_mshr_install_valid),
    .fill_mshr_release_valid     (fill_mshr_release_valid),
    .fill_data_valid_d           (fill_data_valid_d),
    .tags_memq_push_valid_t      (tags_memq_push_valid_t),
    .tags_memq_push_t            (tags_memq_push_t),
    .mem_response_valid          (mem_response_valid),
    .mem_response_ready          (mem_response_ready),
    .mem_response                (mem_response),
    .fill_csr_protocol_error     (fill_csr_protocol_error),
    .mshr_state                  (u_mshr.state_q),
    .mshr_read_sent              (u_mshr.read_sent_q),
    .mshr_line                   (u_mshr.line_q),
    .mshr_way                    (u_mshr.way_q),
    .mshr_no_install             (u_mshr.no_install_q),
    .mshr_count                  (u_mshr.count_q),
    .way_state                   (u_tags.state_q),
    .way_tag                     (u_tags.tag_q),
    .way_mshr                    (u_tags.way_mshr_q),
    .way_count                   (u_tags.way_count_q),
    .way_no_install              (u_tags.way_no_install_q)
);

bind tb_gzws_lsu_core gzws_lsu_fill_checker #(
    .NUM_WARPS   (NUM_WARPS),
    .WARP_WIDTH  (WARP_WIDTH),
    .NUM_LANES   (NUM_LANES),
    .NUM_REGS    (NUM_REGS),
    .L1_SETS     (L1_SETS),
    .L1_WAYS     (L1_WAYS),
    .NUM_MSHRS   (NUM_MSHRS),
    .MSHR_TARGETS(MSHR_TARGETS),
    .NUM_SLOTS   (NUM_SLOTS)
) u_fill_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .mem_response_valid     (mem_response_valid),
    .mem_response_ready     (mem_response_ready),
    .mem_response           (mem_response),
    .fill_busy              (fill_csr_busy),
    .fill_mshr_install_valid(fill_mshr_install_valid),
    .fill_mshr_release_valid(fill_mshr_release_valid),
    .mshr_fill_no_install   (mshr_fill_no_install),
    .fill_tags_install_valid(fill_tags_install_valid),
    .fill_tags_install_set  (fill_tags_install_set),
    .fill_tags_install_way  (fill_tags_install_way),
    .fill_tags_install_keep (fill_tags_install_keep),
    .fill_tags_d_hold       (fill_tags_d_hold),
    .fill_data_valid_d      (fill_data_valid_d),
    .fill_data_request_d    (fill_data_request_d),
    .tags_data_valid_d      (tags_data_valid_d),
    .fill_memq_ack_valid    (fill_memq_ack_valid),
    .fill_memq_ack_error    (fill_memq_ack_error),
    .fill_csr_read_error    (fill_csr_read_error),
    .fill_csr_protocol_error(fill_csr_protocol_error),
    .fill_csr_busy          (fill_csr_busy),
    .way_state              (u_tags.state_q)
);
