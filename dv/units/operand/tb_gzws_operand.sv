// the testbench takes every parameter of a build, and the operand path uses only some of them
/* verilator lint_off UNUSEDPARAM */
module tb_gzws_operand
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS = BUILD_R.num_warps,
    parameter int WARP_WIDTH = BUILD_R.warp_width,
    parameter int NUM_LANES = BUILD_R.num_lanes,
    parameter int NUM_BANKS = BUILD_R.num_banks,
    parameter int NUM_COLLECTORS = BUILD_R.num_collectors,
    parameter int NUM_REGS = BUILD_R.num_regs,
    parameter int STACK_DEPTH = BUILD_R.stack_depth,
    parameter int GROUP_SIZE = NUM_WARPS,
    parameter variant_e VARIANT = BUILD_R.variant,
    parameter int GROUP_WAIT_LIMIT = BUILD_R.group_wait_limit,
    parameter int CREDIT_WAIT_LIMIT = BUILD_R.credit_wait_limit,
    localparam int OPERAND_READS = NUM_COLLECTORS * NUM_SOURCES,
    localparam int BANK_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1,
    localparam int BANK_ADDR_W = $clog2(
        NUM_WARPS * (WARP_WIDTH / NUM_LANES) * NUM_REGS / NUM_BANKS
    ),
    `include "gzws_types.svh"
);

  localparam int CLOCK_PERIOD = 10;
  localparam int MESSAGE_LIMIT = 20;
  localparam int LATENCY_MEDIAN_TARGET = 2;
  localparam int LATENCY_P99_TARGET = 6;
  localparam real RATE_TARGET = 0.9;
  localparam int WRITE_QUEUE_DEPTH = 4;
  localparam string BUILD_NAME = (VARIANT == VARIANT_C) ? "C" : "R";

  // build C simulates about thirty times slower per cycle, so its streams are a quarter as long
  localparam int STREAM_CYCLES = (VARIANT == VARIANT_C) ? 5000 : 20000;

  typedef struct packed {
    warp_t      warp;
    lane_rows_t rows;
    reg_t       register_index;
    lanes_t     lanes;
    lane_data_t data;
  } record_t;

  logic clk;
  logic rst_n;
  logic former_operand_alloc_valid_c0;
  subwarp_t former_operand_alloc_c0;
  logic operand_former_ready_c0;
  source_read_t [OPERAND_READS-1:0] operand_scoreboard_reads;
  logic [NUM_COLLECTORS-1:0] operand_dispatch_busy;
  logic [NUM_COLLECTORS-1:0] operand_dispatch_complete;
  unit_e [NUM_COLLECTORS-1:0] operand_dispatch_unit;
  dispatch_t [NUM_COLLECTORS-1:0] operand_dispatch_subwarp;
  logic [NUM_COLLECTORS-1:0][NUM_COLLECTORS-1:0] operand_dispatch_older;
  logic [NUM_COLLECTORS-1:0] dispatch_operand_take;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0] writeback_operand_write_valid;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0][BANK_ADDR_W-1:0] writeback_operand_write_address;
  data_t [NUM_LANES-1:0][NUM_BANKS-1:0] writeback_operand_write_data;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0] operand_writeback_bank_urgent;

  gzws_operand #(
      .NUM_WARPS     (NUM_WARPS),
      .WARP_WIDTH    (WARP_WIDTH),
      .NUM_LANES     (NUM_LANES),
      .NUM_BANKS     (NUM_BANKS),
      .NUM_COLLECTORS(NUM_COLLECTORS),
      .NUM_REGS      (NUM_REGS),
      .VARIANT       (VARIANT)
  ) u_dut (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .former_operand_alloc_valid_c0  (former_operand_alloc_valid_c0),
      .former_operand_alloc_c0        (former_operand_alloc_c0),
      .operand_former_ready_c0        (operand_former_ready_c0),
      .operand_scoreboard_reads       (operand_scoreboard_reads),
      .operand_dispatch_busy          (operand_dispatch_busy),
      .operand_dispatch_complete      (operand_dispatch_complete),
      .operand_dispatch_unit          (operand_dispatch_unit),
      .operand_dispatch_subwarp       (operand_dispatch_subwarp),
      .operand_dispatch_older         (operand_dispatch_older),
      .dispatch_operand_take          (dispatch_operand_take),
      .writeback_operand_write_valid  (writeback_operand_write_valid),
      .writeback_operand_write_address(writeback_operand_write_address),
      .writeback_operand_write_data   (writeback_operand_write_data),
      .operand_writeback_bank_urgent  (operand_writeback_bank_urgent)
  );

  // collectors with words returning this cycle, read from the design only to confirm that
  // the directed refill case was reached
  logic [NUM_COLLECTORS-1:0] returning;

  for (genvar collector = 0; collector < NUM_COLLECTORS; collector++) begin : g_returning
    assign returning[collector] = u_dut.g_collector[collector].u_collector.capture != '0;
  end

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // register contents model and registers read by sub-warps in flight
  data_t                      model_data         [NUM_WARPS] [ROWS][NUM_REGS] [NUM_LANES];
  int                         read_locks         [NUM_WARPS] [ROWS][NUM_REGS];

  // sub-warps in flight, keyed by the sequence number carried in the immediate
  subwarp_t                   flight_subwarp     [int];
  longint                     flight_alloc_cycle [int];
  bit                         flight_complete    [int];
  logic     [NUM_SOURCES-1:0] flight_read        [int];

  // traffic knobs
  int                         offer_percent;
  int                         write_percent;
  int                         take_percent;
  bit                         full_lanes;
  bit                         two_sources;
  bit                         alu_only;

  // driver state
  longint                     cycle;
  int                         next_sequence;
  bit                         offer_valid;
  subwarp_t                   offer;
  subwarp_t                   directed_offers    [        $];
  record_t                    records            [        $];
  int                         hammer_cycles;
  logic     [     BANK_W-1:0] hammer_bank;

  // results
  int                         passed;
  int                         failed;
  int                         messages;
  int                         latencies          [        $];
  longint                     accepted_count;
  longint                     write_count;
  longint                     last_latency;
  longint                     first_urgent_cycle;
  int                         held_for_urgent;
  int                         refills_on_return;
  int                         latency_of         [int];

  function automatic void fail(string text);
    failed++;
    if (messages < MESSAGE_LIMIT) begin
      $display("FAIL cycle %0d: %s", cycle, text);
    end
    messages++;
  endfunction

  function automatic void check(bit condition, string text);
    if (condition) begin
      passed++;
    end else begin
      fail(text);
    end
  endfunction

  // a missed target is named by its FIGURE key, so that a known-failure entry can list it
  function automatic void check_target(bit condition, string name, string text);
    if (condition) passed++;
    else gzws_run_end_pkg::miss(name, text);
  endfunction

  function automatic int random_below(int limit);
    return int'($urandom_range(limit - 1, 0));
  endfunction

  // locks follow the register of every valid lane of every valid source
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void lock_sources(subwarp_t subwarp, int delta);
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (subwarp.src_valid[source]) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (subwarp.lane_valid[lane]) begin
            read_locks[subwarp.warp][subwarp.lane_row[lane]][subwarp.src_reg[source]] += delta;
          end
        end
      end
    end
  endfunction

  // the former gives every lane of a full mask one row, and scatters rows only in variant C
  function automatic bit scattered_rows();
    return VARIANT == VARIANT_C && !full_lanes;
  endfunction

  function automatic subwarp_t random_subwarp();
    subwarp_t subwarp;
    row_t     row;
    subwarp = '0;
    subwarp.warp = warp_t'(random_below(NUM_WARPS));
    subwarp.unit = alu_only ? UNIT_ALU : unit_e'(random_below(NUM_EXEC_UNITS));
    subwarp.opcode = OPCODE_W'($urandom);
    subwarp.pc = $urandom;
    subwarp.tag.warp = subwarp.warp;
    subwarp.tag.dst_reg = reg_t'($urandom);
    subwarp.tag.dst_valid = 1'($urandom);
    subwarp.tag.branch = 1'($urandom);
    subwarp.src_valid = two_sources ? 3'b011 : NUM_SOURCES'($urandom);
    for (int source = 0; source < NUM_SOURCES; source++) begin
      subwarp.src_reg[source] = reg_t'(random_below(NUM_REGS));
    end
    if (!two_sources && random_below(5) == 0) begin
      subwarp.src_reg[1+random_below(NUM_SOURCES-1)] = subwarp.src_reg[0];
    end
    subwarp.lane_valid = full_lanes ? '1 : lanes_t'($urandom);
    if (subwarp.lane_valid == '0) begin
      subwarp.lane_valid[random_below(NUM_LANES)] = 1'b1;
    end
    row = row_t'(random_below(ROWS));
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      subwarp.lane_row[lane] = scattered_rows() ? row_t'(random_below(ROWS)) : row;
    end
    return subwarp;
  endfunction

  // register bank mapping as the specification gives it
  function automatic logic [BANK_W-1:0] lane_bank(warp_t warp, row_t row, reg_t register_index);
    return BANK_W'((int'(register_index) + int'(warp) + int'(row)) % NUM_BANKS);
  endfunction

  function automatic logic [BANK_ADDR_W-1:0] lane_address(warp_t warp, row_t row,
                                                          reg_t register_index);
    return BANK_ADDR_W'((int'(warp) * ROWS + int'(row)) * (NUM_REGS / NUM_BANKS) +
                        int'(register_index) / NUM_BANKS);
  endfunction

  // sequence number and locks are set when an offer is made
  function automatic void make_offer(subwarp_t subwarp);
    subwarp.imm = data_t'(next_sequence);
    next_sequence++;
    offer = subwarp;
    offer_valid = 1'b1;
    lock_sources(subwarp, 1);
  endfunction

  function automatic data_t expected_operand(subwarp_t subwarp, int source, int lane);
    if (!subwarp.src_valid[source] || !subwarp.lane_valid[lane]) begin
      return '0;
    end
    return model_data[subwarp.warp][subwarp.lane_row[lane]][subwarp.src_reg[source]][lane];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [NUM_SOURCES-1:0] reads_of(int collector);
    logic [NUM_SOURCES-1:0] valid;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      valid[source] = operand_scoreboard_reads[collector*NUM_SOURCES+source].valid;
    end
    return valid;
  endfunction

  // a source is unread from allocation until its data returns, never once complete,
  // and never unread again after it was reported read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void check_reads(int collector, int identity);
    source_read_t read;
    subwarp_t     subwarp;
    subwarp = flight_subwarp[identity];
    for (int source = 0; source < NUM_SOURCES; source++) begin
      read = operand_scoreboard_reads[collector*NUM_SOURCES+source];
      if (read.valid && (!subwarp.src_valid[source] || read.warp != subwarp.warp ||
                         read.register_index != subwarp.src_reg[source])) begin
        fail($sformatf("collector %0d source %0d unread entry is wrong", collector, source));
      end
      if (read.valid && operand_dispatch_complete[collector]) begin
        fail($sformatf("collector %0d source %0d unread while complete", collector, source));
      end
      if (read.valid && flight_read[identity][source]) begin
        fail($sformatf("collector %0d source %0d unread again", collector, source));
      end
      if (!read.valid) begin
        flight_read[identity][source] = 1'b1;
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // every busy collector must hold a sub-warp in flight, in allocation order
  task automatic observe_collectors();
    int identity[NUM_COLLECTORS];
    for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
      identity[collector] = -1;
      if (operand_dispatch_busy[collector]) begin
        identity[collector] = int'(operand_dispatch_subwarp[collector].imm);
        if (!flight_subwarp.exists(identity[collector])) begin
          fail($sformatf("collector %0d holds unknown sub-warp %0d", collector, identity[collector]
               ));
          identity[collector] = -1;
        end else begin
          if (operand_dispatch_complete[collector] && !flight_complete[identity[collector]]) begin
            flight_complete[identity[collector]] = 1'b1;
            last_latency = cycle - flight_alloc_cycle[identity[collector]];
            latencies.push_back(int'(last_latency));
            latency_of[identity[collector]] = int'(last_latency);
          end
          check_reads(collector, identity[collector]);
        end
      end else if (reads_of(collector) != '0) begin
        fail($sformatf("idle collector %0d reports unread sources", collector));
      end
    end
    for (int first = 0; first < NUM_COLLECTORS; first++) begin
      for (int second = 0; second < NUM_COLLECTORS; second++) begin
        if (first != second && identity[first] >= 0 && identity[second] >= 0) begin
          if (identity[first] == identity[second]) begin
            fail($sformatf("sub-warp %0d in two collectors", identity[first]));
          end else if (operand_dispatch_older[first][second] !=
                       (identity[first] < identity[second])) begin
            fail($sformatf("age of collectors %0d and %0d", first, second));
          end
        end
      end
    end
  endtask

  task automatic check_dispatch(int collector);
    int        identity;
    subwarp_t  sent;
    dispatch_t seen;
    bit        match;
    seen = operand_dispatch_subwarp[collector];
    identity = int'(seen.imm);
    if (!flight_subwarp.exists(identity)) begin
      fail($sformatf("take of unknown sub-warp %0d", identity));
      return;
    end
    sent = flight_subwarp[identity];
    match = seen.opcode == sent.opcode && seen.pc == sent.pc && seen.tag == sent.tag &&
        seen.lane_valid == sent.lane_valid && seen.lane_row == sent.lane_row &&
        operand_dispatch_unit[collector] == sent.unit;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (seen.operand[source][lane] != expected_operand(sent, source, lane)) begin
          if (match) begin
            fail($sformatf(
                 "sub-warp %0d source %0d lane %0d: %h, model %h",
                 identity,
                 source,
                 lane,
                 seen.operand[source][lane],
                 expected_operand(
                     sent, source, lane
                 )
                 ));
          end
          match = 1'b0;
        end
      end
    end
    check(match, $sformatf("sub-warp %0d fields", identity));
    lock_sources(sent, -1);
    flight_subwarp.delete(identity);
    flight_alloc_cycle.delete(identity);
    flight_complete.delete(identity);
    flight_read.delete(identity);
  endtask

  // dispatch sink, the oldest complete collector per unit by the testbench's own order
  task automatic choose_takes();
    int chosen;
    dispatch_operand_take = '0;
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      chosen = -1;
      for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
        if (operand_dispatch_complete[collector] && operand_dispatch_unit[collector] == unit_e'(unit))
        begin
          if (chosen < 0 || operand_dispatch_subwarp[collector].imm <
              operand_dispatch_subwarp[chosen].imm) begin
            chosen = collector;
          end
        end
      end
      if (chosen >= 0 && random_below(100) < take_percent) begin
        dispatch_operand_take[chosen] = 1'b1;
        check_dispatch(chosen);
      end
    end
  endtask

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit record_allowed(record_t record);
    logic [BANK_W-1:0] bank;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (record.lanes[lane]) begin
        bank = lane_bank(record.warp, record.rows[lane], record.register_index);
        if (operand_writeback_bank_urgent[lane][bank] ||
            read_locks[record.warp][record.rows[lane]][record.register_index] != 0) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic void write_lane(int lane, warp_t warp, row_t row, reg_t register_index,
                                     data_t data);
    logic [BANK_W-1:0] bank;
    bank = lane_bank(warp, row, register_index);
    if (writeback_operand_write_valid[lane][bank]) begin
      fail("testbench wrote one bank twice");
    end
    writeback_operand_write_valid[lane][bank] = 1'b1;
    writeback_operand_write_address[lane][bank] = lane_address(warp, row, register_index);
    writeback_operand_write_data[lane][bank] = data;
    model_data[warp][row][register_index][lane] = data;
  endfunction

  // writeback driver, records queue up and the head is written once its banks are free
  task automatic drive_writes();
    record_t record;
    row_t row;
    reg_t register_index;
    warp_t warp;
    writeback_operand_write_valid = '0;
    writeback_operand_write_address = '0;
    writeback_operand_write_data = '0;
    if (hammer_cycles > 0) begin
      warp = warp_t'(NUM_WARPS - 1);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        row = row_t'(random_below(ROWS));
        register_index = reg_t'(random_below(NUM_REGS));
        register_index = reg_t
            '(register_index - reg_t'(lane_bank(warp, row, register_index)) + reg_t'(hammer_bank));
        if (operand_writeback_bank_urgent[lane][hammer_bank]) begin
          held_for_urgent++;
        end else if (read_locks[warp][row][register_index] == 0) begin
          write_lane(lane, warp, row, register_index, $urandom);
        end
      end
      hammer_cycles--;
      write_count++;
      return;
    end
    if (records.size() < WRITE_QUEUE_DEPTH && random_below(100) < write_percent) begin
      record.warp = warp_t'(random_below(NUM_WARPS));
      record.register_index = reg_t'(random_below(NUM_REGS));
      record.lanes = full_lanes ? '1 : lanes_t'($urandom);
      row = row_t'(random_below(ROWS));
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        record.rows[lane] = scattered_rows() ? row_t'(random_below(ROWS)) : row;
        record.data[lane] = $urandom;
      end
      records.push_back(record);
    end
    if (records.size() != 0 && record_allowed(records[0])) begin
      record = records.pop_front();
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (record.lanes[lane]) begin
          write_lane(lane, record.warp, record.rows[lane], record.register_index,
                     record.data[lane]);
        end
      end
      write_count++;
    end
  endtask

  task automatic step();
    @(negedge clk);
    observe_collectors();
    choose_takes();

    if (!offer_valid && directed_offers.size() != 0) begin
      make_offer(directed_offers.pop_front());
    end else if (!offer_valid && random_below(100) < offer_percent) begin
      make_offer(random_subwarp());
    end
    former_operand_alloc_valid_c0 = offer_valid;
    former_operand_alloc_c0 = offer_valid ? offer : '0;
    #1;

    drive_writes();
    #1;
    if (operand_writeback_bank_urgent != '0 && first_urgent_cycle < 0) begin
      first_urgent_cycle = cycle;
    end

    refills_on_return += $countones(
        dispatch_operand_take & u_dut.arbiter_collector_alloc & returning
    );
    if (offer_valid && operand_former_ready_c0) begin
      flight_subwarp[int'(offer.imm)] = offer;
      flight_alloc_cycle[int'(offer.imm)] = cycle;
      flight_complete[int'(offer.imm)] = 1'b0;
      flight_read[int'(offer.imm)] = '0;
      offer_valid = 1'b0;
      accepted_count++;
    end
    @(posedge clk);
    cycle++;
  endtask

  task automatic set_traffic(int offers, int writes, int takes, bit full, bit two, bit alu);
    offer_percent = offers;
    write_percent = writes;
    take_percent = takes;
    full_lanes = full;
    two_sources = two;
    alu_only = alu;
  endtask

  task automatic drain();
    int guard;
    offer_percent = 0;
    write_percent = 0;
    take_percent = 100;
    guard = 0;
    while ((offer_valid || flight_subwarp.size() != 0 || records.size() != 0) && guard < 1000) begin
      step();
      guard++;
    end
    check(guard < 1000, "drain finished");
  endtask

  // a reset drops every sub-warp in flight, the register banks keep their contents
  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    former_operand_alloc_valid_c0 = 1'b0;
    dispatch_operand_take = '0;
    writeback_operand_write_valid = '0;
    foreach (flight_subwarp[identity]) begin
      lock_sources(flight_subwarp[identity], -1);
    end
    if (offer_valid) begin
      lock_sources(offer, -1);
    end
    flight_subwarp.delete();
    flight_alloc_cycle.delete();
    flight_complete.delete();
    flight_read.delete();
    offer_valid = 1'b0;
    directed_offers.delete();
    records.delete();
    hammer_cycles = 0;
    #1;
    check(
        operand_former_ready_c0 == 1'b0 && operand_dispatch_busy == '0 &&
          operand_writeback_bank_urgent == '0,
        "outputs idle in reset");
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // directed sub-warp on warp 0, sources on chosen registers
  function automatic subwarp_t directed_subwarp(row_t row, reg_t first, reg_t second,
                                                logic [NUM_SOURCES-1:0] valid);
    subwarp_t subwarp;
    subwarp = '0;
    subwarp.unit = UNIT_ALU;
    subwarp.src_valid = valid;
    subwarp.src_reg[0] = first;
    subwarp.src_reg[1] = second;
    subwarp.src_reg[2] = reg_t'(first + 1'b1);
    subwarp.lane_valid = '1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      subwarp.lane_row[lane] = row;
    end
    return subwarp;
  endfunction

  // directed sub-warps offered on consecutive cycles, each with its expected latency
  task automatic run_directed(subwarp_t subwarps[$], int expected[$], int writes,
                              logic [BANK_W-1:0] bank, string name);
    int first;
    int guard;
    bit busy;
    first = next_sequence;
    directed_offers = subwarps;
    hammer_cycles = writes;
    hammer_bank = bank;
    first_urgent_cycle = -1;
    held_for_urgent = 0;
    refills_on_return = 0;
    latency_of.delete();
    guard = 0;
    busy  = 1'b1;
    while (busy && guard < 100) begin
      step();
      guard++;
      busy = directed_offers.size() != 0 || offer_valid;
      foreach (subwarps[index]) begin
        busy |= flight_subwarp.exists(first + index);
      end
    end
    foreach (expected[index]) begin
      check(latency_of.exists(first + index) && latency_of[first+index] == expected[index],
            $sformatf(
            "%s: sub-warp %0d latency %0d, expected %0d",
            name,
            index,
            latency_of.exists(
                first + index
            ) ? latency_of[first+index] : -1,
            expected[index]
            ));
    end
  endtask

  // every register written once so that no read depends on initial RAM contents
  task automatic preload();
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int group = 0; group < NUM_REGS; group += NUM_BANKS) begin
          @(negedge clk);
          writeback_operand_write_valid = '0;
          for (
              int register_index = group; register_index < group + NUM_BANKS; register_index++
          ) begin
            for (int lane = 0; lane < NUM_LANES; lane++) begin
              write_lane(lane, warp_t'(warp), row_t'(row), reg_t'(register_index), $urandom);
            end
          end
          @(posedge clk);
          cycle++;
        end
      end
    end
    @(negedge clk);
    writeback_operand_write_valid = '0;
  endtask

  function automatic int percentile(int sorted[$], int percent);
    int index;
    index = (sorted.size() * percent + 99) / 100 - 1;
    if (index < 0) begin
      index = 0;
    end
    return sorted[index];
  endfunction

  // full-mask two-source ALU stream with random registers and writes offered on half of the
  // cycles, at the given offer rate; the median is checked at the writeback rate only
  task automatic measure_latency(int cycles, int offers, string name, bit median_checked);
    int    sorted[$];
    int    median;
    int    tail;
    int    histogram[8];
    string line;
    latencies.delete();
    accepted_count = 0;
    write_count = 0;
    set_traffic(offers, 50, 100, 1'b1, 1'b1, 1'b1);
    repeat (cycles) step();
    $display("collect latency, build %s, sub-warps %0.2f and writes %0.2f per cycle:", BUILD_NAME,
             real'(accepted_count) / real'(cycles), real'(write_count) / real'(cycles));
    drain();
    sorted = latencies;
    sorted.sort();
    median = percentile(sorted, 50);
    tail   = percentile(sorted, 99);
    foreach (histogram[index]) histogram[index] = 0;
    foreach (sorted[index]) histogram[sorted[index]<7?sorted[index] : 7]++;
    line = "  cycles:";
    foreach (histogram[index]) line = {line, $sformatf(" %0d:%0d", index, histogram[index])};
    $display("%s (7 counts 7 or more)", line);
    $display("  median %0d cycles (target %0d), 99th percentile %0d cycles (target %0d)", median,
             LATENCY_MEDIAN_TARGET, tail, LATENCY_P99_TARGET);
    if (!median_checked) begin
      $display("  the median is printed, not checked, at this offer rate");
    end
    $display("FIGURE %s_median=%0d target=%0d %0s", name, median, LATENCY_MEDIAN_TARGET,
             median <= LATENCY_MEDIAN_TARGET ? "MET" : "MISSED");
    $display("FIGURE %s_p99=%0d target=%0d %0s", name, tail, LATENCY_P99_TARGET,
             tail <= LATENCY_P99_TARGET ? "MET" : "MISSED");
    if (median_checked) begin
      check_target(median <= LATENCY_MEDIAN_TARGET, {name, "_median"}, $sformatf(
                   "%s median %0d is above %0d", name, median, LATENCY_MEDIAN_TARGET));
    end
    check_target(tail <= LATENCY_P99_TARGET, {name, "_p99"}, $sformatf(
                 "%s 99th percentile %0d is above %0d", name, tail, LATENCY_P99_TARGET));
  endtask

  task automatic measure_rate(int cycles);
    real rate;
    real write_rate;
    accepted_count = 0;
    write_count = 0;
    set_traffic(100, 90, 100, 1'b1, 1'b1, 1'b1);
    repeat (cycles) step();
    rate = real'(accepted_count) / real'(cycles);
    write_rate = real'(write_count) / real'(cycles);
    $display(
        "sub-warp rate, build %s: %0.3f per cycle with %0d collectors (target %0.2f), writes %0.3f per cycle",
        BUILD_NAME, rate, NUM_COLLECTORS, RATE_TARGET, write_rate);
    $display("FIGURE operand_subwarp_rate=%0.3f target=%0.2f %0s", rate, RATE_TARGET,
             rate >= RATE_TARGET ? "MET" : "MISSED");
    check_target(rate >= RATE_TARGET, "operand_subwarp_rate", $sformatf(
                 "sub-warp rate %0.3f is below %0.2f", rate, RATE_TARGET));
    drain();
  endtask

  // a failed run ends in the last final block, after the collect-latency probe has reported
  final gzws_run_end_pkg::close();

  initial begin
    int seed;
    int reset_identity;
    int guard;
    gzws_run_end_pkg::parties++;
    gzws_run_end_pkg::run_name = "operand testbench";
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    messages = 0;
    cycle = 0;
    next_sequence = 0;
    offer_valid = 1'b0;
    directed_offers.delete();
    records.delete();
    hammer_cycles = 0;
    hammer_bank = 0;
    first_urgent_cycle = -1;
    former_operand_alloc_valid_c0 = 1'b0;
    former_operand_alloc_c0 = '0;
    dispatch_operand_take = '0;
    writeback_operand_write_valid = '0;
    writeback_operand_write_address = '0;
    writeback_operand_write_data = '0;
    set_traffic(0, 0, 100, 1'b1, 1'b1, 1'b1);
    foreach (read_locks[warp, row, register_index]) begin
      read_locks[warp][row][register_index] = 0;
    end

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    preload();

    // conflict-free collect, shared read, two reads on one bank
    run_directed('{directed_subwarp(0, 1, 2, 3'b011)}, '{1}, 0, 0, "two banks");
    run_directed('{directed_subwarp(1, 5, 5, 3'b011)}, '{1}, 0, 0, "shared read");
    run_directed('{directed_subwarp(2, 4, reg_t'(4 + NUM_BANKS), 3'b011)}, '{2}, 0, 0,
                 "one bank twice");
    run_directed('{directed_subwarp(3, 7, reg_t'(7 + NUM_BANKS), 3'b111)}, '{2}, 0, 0,
                 "three sources");
    run_directed('{directed_subwarp(0, 9, 9, 3'b000)}, '{1}, 0, 0, "no sources");

    // the second sub-warp refills the first one's collector in the cycle its last words
    // return, and its own second read waits a cycle behind its first on one bank
    run_directed(
        '{directed_subwarp(0, 1, 2, 3'b011), directed_subwarp(1, 4, reg_t'(4 + NUM_BANKS), 3'b011)},
        '{1, 2}, 0, 0, "refill on last return");
    check(refills_on_return == 1, $sformatf(
          "refill on last return: %0d refills of a returning collector", refills_on_return));

    // read and write on one bank in one cycle, the write goes first below the wait bound
    run_directed('{directed_subwarp(0, 3, 3, 3'b001)}, '{2}, 1, lane_bank(0, 0, 3),
                 "write on read bank");
    check(held_for_urgent == 0 && first_urgent_cycle < 0, "write on read bank: no urgent read");

    // writes every cycle, the read takes the bank at the wait bound
    run_directed('{directed_subwarp(1, 6, 6, 3'b001)}, '{1 + READ_WAIT_MAX}, 3 * READ_WAIT_MAX,
                 lane_bank(0, 1, 6), "wait bound");
    check(first_urgent_cycle >= 0, "urgent bank raised");
    check(held_for_urgent > 0, "write held back for the urgent read");
    drain();

    // random traffic with partial lanes, every unit and sink backpressure
    set_traffic(70, 50, 60, 1'b0, 1'b0, 1'b0);
    repeat (STREAM_CYCLES) step();
    drain();

    // reset in mid-traffic and a sub-warp offered in the first cycle after it
    set_traffic(90, 60, 50, 1'b0, 1'b0, 1'b0);
    repeat (500) step();
    apply_reset(3);
    set_traffic(0, 0, 100, 1'b1, 1'b1, 1'b1);
    reset_identity = next_sequence;
    make_offer(directed_subwarp(2, 11, 12, 3'b011));
    former_operand_alloc_valid_c0 = 1'b1;
    former_operand_alloc_c0 = offer;
    #1;
    check(!operand_former_ready_c0, "ready low in the first cycle after reset");
    @(posedge clk);
    cycle++;
    guard = 0;
    while ((offer_valid || flight_subwarp.exists(
        reset_identity
    )) && guard < 20) begin
      step();
      guard++;
    end
    check(guard < 20, "sub-warp after reset dispatched");
    set_traffic(80, 50, 70, 1'b0, 1'b0, 1'b0);
    repeat (2000) step();
    drain();

    // measured figures
    measure_latency(STREAM_CYCLES, 50, "collect_latency", 1'b1);
    measure_latency(STREAM_CYCLES, 100, "collect_latency_full_load", 1'b0);
    measure_rate(STREAM_CYCLES);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) gzws_run_end_pkg::failures++;
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDPARAM */
