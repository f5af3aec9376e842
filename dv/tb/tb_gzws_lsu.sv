// records are unpacked into the model's arrays and checked whole, so parts go unread
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module tb_gzws_lsu
  import gzws_pkg::*;
  import gzws_lsu_pkg::*;
  import gzws_lsu_ref_model::*;
  import gzws_lsu_tb_pkg::*;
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
    `include "gzws_types.svh"
    ,
    `include "gzws_lsu_types.svh"
);

  localparam int LINE_BYTES = 4 * NUM_LANES;
  localparam int IDENTITY_W = $bits(tag_t) + NUM_LANES + $bits(lane_rows_t);

  if (IDENTITY_W > $bits(identity_t)) begin : g_identity_width
    $fatal(1, "the record identity does not fit the reference model's identity_t");
  end

  // register offsets
  localparam logic [CSR_ADDR_W-1:0] CSR_ID = 12'h000;
  localparam logic [CSR_ADDR_W-1:0] CSR_VERSION = 12'h004;
  localparam logic [CSR_ADDR_W-1:0] CSR_CONFIG0 = 12'h008;
  localparam logic [CSR_ADDR_W-1:0] CSR_CONFIG1 = 12'h00c;
  localparam logic [CSR_ADDR_W-1:0] CSR_CONTROL = 12'h010;
  localparam logic [CSR_ADDR_W-1:0] CSR_STATUS = 12'h014;
  localparam logic [CSR_ADDR_W-1:0] CSR_ERROR_STATUS = 12'h020;
  localparam logic [CSR_ADDR_W-1:0] CSR_ERROR_ADDRESS = 12'h024;
  localparam logic [CSR_ADDR_W-1:0] CSR_ERROR = 12'h030;
  localparam logic [CSR_ADDR_W-1:0] CSR_IRQ_ENABLE = 12'h034;
  localparam logic [CSR_ADDR_W-1:0] CSR_LOADS = 12'h040;
  localparam logic [CSR_ADDR_W-1:0] CSR_STORES = 12'h044;
  localparam logic [CSR_ADDR_W-1:0] CSR_ACCESSES = 12'h048;
  localparam logic [CSR_ADDR_W-1:0] CSR_HITS = 12'h04c;
  localparam logic [CSR_ADDR_W-1:0] CSR_MERGES = 12'h050;
  localparam logic [CSR_ADDR_W-1:0] CSR_MISSES = 12'h054;
  localparam logic [CSR_ADDR_W-1:0] CSR_STALL_INSTALL = 12'h058;
  localparam logic [CSR_ADDR_W-1:0] CSR_STALL_TARGETS = 12'h064;
  localparam logic [CSR_ADDR_W-1:0] CSR_STALL_MSHRS = 12'h068;
  localparam logic [CSR_ADDR_W-1:0] CSR_STALL_WAYS = 12'h06c;
  localparam logic [CSR_ADDR_W-1:0] CSR_STALL_QUEUE = 12'h070;

  localparam int STATUS_BUSY = 0;
  localparam int STATUS_INVALIDATING = 1;
  localparam int STATUS_DRAINED = 2;

  localparam logic [7:0] OPCODE_ILLEGAL_LOW = 8'h02;
  localparam logic [7:0] OPCODE_ILLEGAL_HIGH = 8'hff;

  logic clk;
  logic rst_n;
  logic dispatch_valid;
  logic dispatch_ready;
  dispatch_t dispatch_subwarp;
  logic writeback_valid;
  logic writeback_ready;
  writeback_t writeback_record;
  logic mem_request_valid;
  logic mem_request_ready;
  mem_request_t mem_request;
  logic mem_response_valid;
  logic mem_response_ready;
  mem_response_t mem_response;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [CSR_ADDR_W-1:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  gzws_lsu #(
      .NUM_WARPS(NUM_WARPS),
      .WARP_WIDTH(WARP_WIDTH),
      .NUM_LANES(NUM_LANES),
      .NUM_REGS(NUM_REGS),
      .L1_SETS(L1_SETS),
      .L1_WAYS(L1_WAYS),
      .NUM_MSHRS(NUM_MSHRS),
      .MSHR_TARGETS(MSHR_TARGETS),
      .NUM_SLOTS(NUM_SLOTS),
      .MEM_QUEUE_DEPTH(MEM_QUEUE_DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .dispatch_valid(dispatch_valid),
      .dispatch_ready(dispatch_ready),
      .dispatch_subwarp(dispatch_subwarp),
      .writeback_valid(writeback_valid),
      .writeback_ready(writeback_ready),
      .writeback_record(writeback_record),
      .mem_request_valid(mem_request_valid),
      .mem_request_ready(mem_request_ready),
      .mem_request(mem_request),
      .mem_response_valid(mem_response_valid),
      .mem_response_ready(mem_response_ready),
      .mem_response(mem_response),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq)
  );

  gzws_lsu_mem_model #(
      .NUM_WARPS(NUM_WARPS),
      .WARP_WIDTH(WARP_WIDTH),
      .NUM_LANES(NUM_LANES),
      .NUM_REGS(NUM_REGS),
      .L1_SETS(L1_SETS),
      .L1_WAYS(L1_WAYS),
      .NUM_MSHRS(NUM_MSHRS),
      .MSHR_TARGETS(MSHR_TARGETS),
      .NUM_SLOTS(NUM_SLOTS),
      .MEM_QUEUE_DEPTH(MEM_QUEUE_DEPTH)
  ) memory (
      .clk(clk),
      .rst_n(rst_n),
      .mem_request_valid(mem_request_valid),
      .mem_request_ready(mem_request_ready),
      .mem_request(mem_request),
      .mem_response_valid(mem_response_valid),
      .mem_response_ready(mem_response_ready),
      .mem_response(mem_response)
  );

  gzws_lsu_tb_log log;
  gzws_lsu_tb_random random;
  gzws_lsu_ref_model model;
  string test_name;
  int seed;
  longint watchdog_limit;
  bit test_reported;

  // knobs
  int dispatch_gap_percent;
  int writeback_ready_percent;
  bit dispatch_during_reset;
  bit traffic_stop;
  bit reset_applied;
  bit region_loaded;
  int instructions;

  // dispatch driver
  dispatch_t send_queue[$];
  bit dispatch_presenting;
  bit next_dispatch_valid;
  dispatch_t next_dispatch;
  bit next_writeback_ready;

  // observations
  bit writeback_waiting;
  writeback_t writeback_held;
  bit writeback_presenting;
  longint presentation_start;
  writeback_t last_record;
  longint last_accept_cycle;
  longint accept_cycles[$];
  longint return_cycles[$];
  bit measuring;
  longint latency_max;
  int in_flight_max;
  int reads_outstanding_max;
  error_bits_t expected_errors;
  int unsigned read_errors_seen;
  int unsigned write_errors_seen;
  int unsigned injected_seen;
  int unsigned reads_base;
  longint release_cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // inputs change one time unit after the rising edge and outputs are sampled at the falling
  // edge, so a handshake seen at a falling edge takes place at the next rising edge
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    log.cycle++;
    #1;
    dispatch_valid = next_dispatch_valid;
    dispatch_subwarp = next_dispatch;
    writeback_ready = next_writeback_ready;
  end
  /* verilator lint_on BLKSEQ */

  // the observer updates the testbench's state in order, as the driver above does
  /* verilator lint_off BLKSEQ */
  always @(negedge clk) begin
    if (log.cycle > watchdog_limit) begin
      log.error($sformatf("watchdog: %0d cycles, %0d sub-warps queued, %0d in flight", log.cycle,
                          send_queue.size(), model.in_flight.size()));
      $finish;
    end
    if (!reset_applied) begin
      // before the first reset the unit holds random state
    end else if (!rst_n) begin
      if (dispatch_ready || writeback_valid || mem_request_valid || mem_response_ready)
        log.error("a ready or valid output of the unit is high in reset");
      writeback_waiting = 1'b0;
      writeback_presenting = 1'b0;
      if (!dispatch_during_reset) dispatch_presenting = 1'b0;
      drive_next();
    end else begin
      observe();
    end
  end
  /* verilator lint_on BLKSEQ */

  function automatic identity_t identity_of(tag_t tag, lanes_t lane_valid, lane_rows_t lane_row);
    return identity_t'({tag, lane_valid, lane_row});
  endfunction

  function automatic ref_op_e ref_op_of(logic [OPCODE_W-1:0] opcode);
    case (op_of(opcode))
      OP_LOAD:  return REF_LOAD;
      OP_STORE: return REF_STORE;
      default:  return REF_ILLEGAL;
    endcase
  endfunction

  function automatic void accept(dispatch_t subwarp);
    bit lane_valid[] = new[NUM_LANES];
    int unsigned address[] = new[NUM_LANES];
    logic [31:0] store_data[] = new[NUM_LANES];
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_valid[lane] = subwarp.lane_valid[lane];
      address[lane] = subwarp.operand[0][lane] + subwarp.imm;
      store_data[lane] = subwarp.operand[1][lane];
    end
    if (ref_op_of(subwarp.opcode) == REF_ILLEGAL) expected_errors[ERROR_OPCODE] = 1'b1;
    model.accept(log.cycle, identity_of(subwarp.tag, subwarp.lane_valid, subwarp.lane_row),
                 ref_op_of(subwarp.opcode), subwarp.tag.dst_valid, lane_valid, address, store_data);
    last_accept_cycle = log.cycle;
    if (measuring) accept_cycles.push_back(log.cycle);
  endfunction

  function automatic void check_record(writeback_t record);
    logic [31:0] data[] = new[NUM_LANES];
    for (int lane = 0; lane < NUM_LANES; lane++) data[lane] = record.data[lane];
    model.check_record(presentation_start, identity_of(record.tag, record.lane_valid,
                                                       record.lane_row), record.write, data,
                       record.taken == '0);
    if (model.last_latency > latency_max) latency_max = model.last_latency;
    last_record = record;
    if (measuring) return_cycles.push_back(log.cycle);
  endfunction

  function automatic void drive_next();
    if (!dispatch_presenting && send_queue.size() != 0 &&
        (dispatch_during_reset && !rst_n || !random.percent(dispatch_gap_percent)))
      dispatch_presenting = 1'b1;
    next_dispatch_valid = dispatch_presenting;
    next_dispatch = dispatch_presenting ? send_queue[0] : '0;
    next_writeback_ready = random.percent(writeback_ready_percent);
  endfunction

  function automatic void observe();
    int unsigned line;
    longint at_cycle;

    // memory-side events
    while (memory.take_read_error(line, at_cycle)) model.read_error(line);
    if (memory.read_errors_total != read_errors_seen) expected_errors[ERROR_READ] = 1'b1;
    if (memory.write_errors_total != write_errors_seen) expected_errors[ERROR_WRITE] = 1'b1;
    if (memory.injected_total != injected_seen) expected_errors[ERROR_PROTOCOL] = 1'b1;
    read_errors_seen = memory.read_errors_total;
    write_errors_seen = memory.write_errors_total;
    injected_seen = memory.injected_total;
    if (memory.reads_outstanding() > reads_outstanding_max)
      reads_outstanding_max = memory.reads_outstanding();

    // records
    if (writeback_waiting && (!writeback_valid || writeback_record != writeback_held))
      log.error("writeback record withdrawn or changed before it was taken");
    if (writeback_valid && !writeback_presenting) begin
      writeback_presenting = 1'b1;
      presentation_start = log.cycle;
    end
    if (writeback_valid && writeback_ready) begin
      check_record(writeback_record);
      writeback_presenting = 1'b0;
    end
    writeback_waiting = writeback_valid && !writeback_ready;
    writeback_held = writeback_record;

    // sub-warps
    if (dispatch_valid && dispatch_ready) begin
      accept(send_queue.pop_front());
      dispatch_presenting = 1'b0;
    end
    if (model.in_flight.size() > in_flight_max) in_flight_max = model.in_flight.size();
    if (model.in_flight.size() > NUM_SLOTS)
      log.error($sformatf("%0d sub-warps in flight, above NUM_SLOTS", model.in_flight.size()));
    while (model.errors.size() != 0) log.error(model.errors.pop_front());
    drive_next();
  endfunction

  // apb
  task automatic apb_transfer(input logic write, input logic [CSR_ADDR_W-1:0] address,
                              input logic [31:0] write_data, output logic [31:0] read_data,
                              output logic error, output int wait_states, input bit now = 1'b0);
    if (!now) begin
      @(posedge clk);
      #1;
    end
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = address;
    apb_pwdata = write_data;
    @(posedge clk);
    #1;
    apb_penable = 1'b1;
    wait_states = 0;
    forever begin
      @(negedge clk);
      if (apb_pready) break;
      wait_states++;
      if (wait_states > 16) begin
        log.error($sformatf("apb transfer at 0x%03h never completed", address));
        break;
      end
    end
    read_data = apb_prdata;
    error = apb_pslverr;
    @(posedge clk);
    #1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
  endtask

  task automatic csr_read(input logic [CSR_ADDR_W-1:0] address, output logic [31:0] value);
    logic error;
    int wait_states;
    apb_transfer(1'b0, address, '0, value, error, wait_states);
    if (error) log.error($sformatf("read of 0x%03h completed with pslverr", address));
    if (wait_states != 1)
      log.error($sformatf("read of 0x%03h took %0d wait states", address, wait_states));
  endtask

  task automatic csr_write(input logic [CSR_ADDR_W-1:0] address, input logic [31:0] value);
    logic [31:0] read_data;
    logic error;
    int wait_states;
    apb_transfer(1'b1, address, value, read_data, error, wait_states);
    if (error) log.error($sformatf("write of 0x%03h completed with pslverr", address));
    if (read_data != 0)
      log.error($sformatf("write of 0x%03h returned data 0x%08h", address, read_data));
    if (wait_states != 1)
      log.error($sformatf("write of 0x%03h took %0d wait states", address, wait_states));
  endtask

  task automatic csr_expect(input logic [CSR_ADDR_W-1:0] address, input logic [31:0] expected,
                            input string name);
    logic [31:0] value;
    csr_read(address, value);
    if (value !== expected)
      log.error($sformatf("%s reads 0x%08h, expected 0x%08h", name, value, expected));
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // sub-warps built by the testbench, with the issue stage's rules for invalid lanes
  function automatic dispatch_t make_subwarp(logic [OPCODE_W-1:0] opcode, int warp, int dst_reg,
                                             bit dst_valid, logic [31:0] imm, lanes_t lane_valid,
                                             lane_rows_t lane_row, int unsigned address[],
                                             logic [31:0] store_data[]);
    dispatch_t subwarp = '0;
    subwarp.opcode = opcode;
    subwarp.imm = imm;
    subwarp.pc = random.next();
    subwarp.tag.warp = warp_t'(warp);
    subwarp.tag.dst_reg = reg_t'(dst_reg);
    subwarp.tag.dst_valid = dst_valid;
    subwarp.lane_valid = lane_valid;
    subwarp.lane_row = lane_row;
    for (int lane = 0; lane < NUM_LANES; lane++)
    if (lane_valid[lane]) begin
      subwarp.operand[0][lane] = address[lane] - imm;
      subwarp.operand[1][lane] = store_data[lane];
    end
    return subwarp;
  endfunction

  // one instruction of a warp, split into sub-warps as variant R or C forms them
  function automatic void queue_instruction(bit variant_c, logic [OPCODE_W-1:0] opcode, int warp,
                                            int dst_reg, bit dst_valid, logic [31:0] imm,
                                            mask_t active, int unsigned address[],
                                            logic [31:0] store_data[]);
    int unsigned lane_address[] = new[NUM_LANES];
    logic [31:0] lane_data[] = new[NUM_LANES];
    if (!variant_c) begin
      for (int row = 0; row < ROWS; row++) begin
        lanes_t lane_valid = '0;
        lane_rows_t lane_row;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          lane_valid[lane] = active[row*NUM_LANES+lane];
          lane_row[lane] = row_t'(row);
          lane_address[lane] = address[row*NUM_LANES+lane];
          lane_data[lane] = store_data[row*NUM_LANES+lane];
        end
        if (lane_valid != '0)
          send_queue.push_back(make_subwarp(opcode, warp, dst_reg, dst_valid, imm, lane_valid,
                                            lane_row, lane_address, lane_data));
      end
    end else begin
      int depth = 0;
      int rows_of_lane[NUM_LANES][$];
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int row = 0; row < ROWS; row++)
        if (active[row*NUM_LANES+lane]) rows_of_lane[lane].push_back(row);
        if (rows_of_lane[lane].size() > depth) depth = rows_of_lane[lane].size();
      end
      for (int step = 0; step < depth; step++) begin
        lanes_t lane_valid = '0;
        lane_rows_t lane_row = '0;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          lane_address[lane] = 0;
          lane_data[lane] = 0;
          if (rows_of_lane[lane].size() > step) begin
            int thread = rows_of_lane[lane][step] * NUM_LANES + lane;
            lane_valid[lane] = 1'b1;
            lane_row[lane] = row_t'(rows_of_lane[lane][step]);
            lane_address[lane] = address[thread];
            lane_data[lane] = store_data[thread];
          end
        end
        send_queue.push_back(make_subwarp(opcode, warp, dst_reg, dst_valid, imm, lane_valid,
                                          lane_row, lane_address, lane_data));
      end
    end
  endfunction

  // addresses and masks
  function automatic int unsigned address_of_line(int unsigned line, int word);
    return line * LINE_BYTES + word * 4;
  endfunction

  function automatic int unsigned line_in_set(int set, int index);
    return (index + 8) * L1_SETS + set;
  endfunction

  function automatic mask_t full_mask();
    return '1;
  endfunction

  function automatic void unit_stride(int unsigned base, ref int unsigned address[]);
    address = new[WARP_WIDTH];
    foreach (address[thread]) address[thread] = base + 4 * thread;
  endfunction

  function automatic void broadcast(int unsigned base, ref int unsigned address[]);
    address = new[WARP_WIDTH];
    foreach (address[thread]) address[thread] = base;
  endfunction

  function automatic void random_data(ref logic [31:0] data[]);
    data = new[WARP_WIDTH];
    foreach (data[thread]) data[thread] = random.next();
  endfunction

  function automatic void preload(int unsigned byte_address, logic [31:0] value);
    memory.load_word(byte_address, value);
    model.load_word(byte_address, value);
  endfunction

  function automatic void preload_line(int unsigned line);
    for (int word = 0; word < NUM_LANES; word++)
    preload(address_of_line(line, word), random.next());
  endfunction

  // a load or store of some lanes of one sub-warp, lane l on address[l]
  function automatic void queue_lanes(logic [OPCODE_W-1:0] opcode, int warp, lanes_t lane_valid,
                                      int unsigned address[], logic [31:0] store_data[]);
    lane_rows_t lane_row = '0;
    logic [31:0] lane_data[] = new[NUM_LANES];
    foreach (lane_data[lane]) lane_data[lane] = store_data[lane];
    send_queue.push_back(make_subwarp(opcode, warp, random.range(0, NUM_REGS - 1),
                                      opcode != OPCODE_SW, random.next(), lane_valid, lane_row,
                                      address, lane_data));
  endfunction

  function automatic void queue_one(logic [OPCODE_W-1:0] opcode, int warp, int lane,
                                    int unsigned byte_address, logic [31:0] value = 0);
    int unsigned address[] = new[NUM_LANES];
    logic [31:0] data[] = new[NUM_LANES];
    lanes_t lane_valid = '0;
    lane_valid[lane] = 1'b1;
    address[lane] = byte_address;
    data[lane] = value;
    queue_lanes(opcode, warp, lane_valid, address, data);
  endfunction

  typedef logic [31:0] words_t[];

  function automatic words_t address_data(int unsigned address[]);
    logic [31:0] data[] = new[address.size()];
    foreach (data[index]) data[index] = random.next();
    return data;
  endfunction

  // waits until every queued sub-warp has returned its record
  task automatic wait_records();
    while (send_queue.size() != 0 || dispatch_presenting || model.in_flight.size() != 0)
      @(negedge clk);
  endtask

  task automatic wait_status_bit(int bit_index, logic value, int limit);
    logic [31:0] status;
    for (int attempt = 0; attempt < limit; attempt++) begin
      csr_read(CSR_STATUS, status);
      if (status[bit_index] == value) return;
    end
    log.error($sformatf("STATUS bit %0d did not become %0d", bit_index, value));
  endtask

  task automatic read_counter(input logic [CSR_ADDR_W-1:0] address, output int unsigned value);
    logic [31:0] data;
    csr_read(address, data);
    value = data;
  endtask

  function automatic void clear_expected_counts();
    model.clear_counts();
    reads_base = memory.reads_total;
  endfunction

  // the end of every test: drain, memory, counters, error bits and interrupt
  task automatic finish_test();
    int unsigned addresses[$];
    int unsigned loads, stores, accesses, hits, merges, misses;
    logic [31:0] status;
    logic [31:0] errors;
    logic [31:0] irq_enable;
    memory.request_ready_percent = 100;
    writeback_ready_percent = 100;
    wait_records();
    wait_status_bit(STATUS_DRAINED, 1'b1, 1000);
    csr_read(CSR_STATUS, status);
    if (status[STATUS_BUSY] || status[STATUS_INVALIDATING])
      log.error($sformatf("STATUS 0x%0h when drained", status));
    if (!memory.idle()) log.error("the memory still owes a response when STATUS.DRAINED is set");

    // memory against the shadow memory
    memory.written_words(addresses);
    foreach (model.shadow[word_address]) addresses.push_back(word_address);
    foreach (addresses[index])
      model.check_memory_word(addresses[index], memory.peek_word(addresses[index] << 2));

    // counters since the last reset or clear
    read_counter(CSR_LOADS, loads);
    read_counter(CSR_STORES, stores);
    read_counter(CSR_ACCESSES, accesses);
    read_counter(CSR_HITS, hits);
    read_counter(CSR_MERGES, merges);
    read_counter(CSR_MISSES, misses);
    if (loads != model.loads) log.error($sformatf("LOADS %0d, expected %0d", loads, model.loads));
    if (stores != model.stores)
      log.error($sformatf("STORES %0d, expected %0d", stores, model.stores));
    if (accesses != model.accesses)
      log.error($sformatf("ACCESSES %0d, expected %0d line accesses", accesses, model.accesses));
    if (misses != memory.reads_total - reads_base)
      log.error($sformatf("MISSES %0d, but the memory took %0d line reads", misses,
                          memory.reads_total - reads_base));
    if (hits + merges + misses < model.load_accesses || hits + merges + misses > model.accesses)
      log.error($sformatf("HITS %0d + MERGES %0d + MISSES %0d outside %0d load accesses to %0d accesses",
                          hits, merges, misses, model.load_accesses, model.accesses));

    // error bits and interrupt
    csr_read(CSR_ERROR, errors);
    if (errors[NUM_ERROR_BITS-1:0] != expected_errors || errors[31:NUM_ERROR_BITS] != 0)
      log.error($sformatf("ERROR 0x%0h, expected 0x%0h", errors, expected_errors));
    csr_read(CSR_IRQ_ENABLE, irq_enable);
    wait_cycles(2);
    if (irq != |(errors & irq_enable))
      log.error($sformatf("irq %0d with ERROR 0x%0h and IRQ_ENABLE 0x%0h", irq, errors, irq_enable));

    model.finish();
    model.checkpoint();
    while (model.errors.size() != 0) log.error(model.errors.pop_front());
    log.note($sformatf("%0d sub-warps, %0d line accesses, %0d line reads, %0d writes, %0d read and %0d write errors, at most %0d in flight and %0d reads outstanding",
                       model.accepted, model.accesses, memory.reads_total, memory.writes_total,
                       memory.read_errors_total, memory.write_errors_total, in_flight_max,
                       reads_outstanding_max));
  endtask

  // reset, released after a falling edge so that the first rising edge after it is clear
  task automatic apply_reset(int cycles);
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    reset_applied = 1'b1;
    send_queue.delete();
    dispatch_presenting = 1'b0;
    model.reset();
    expected_errors = '0;
    reads_base = memory.reads_total;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic release_reset();
    #1;
    rst_n = 1'b1;
    release_cycle = log.cycle;
    #1;
    if (dispatch_ready || writeback_valid || mem_request_valid || mem_response_ready)
      log.error("a ready or valid output of the unit is high before the first edge after reset");
  endtask

  // memory contents after a reset that lost work in flight
  function automatic void resync_after_reset();
    int unsigned addresses[$];
    memory.written_words(addresses);
    foreach (model.shadow[word_address]) addresses.push_back(word_address);
    foreach (addresses[index])
      model.reset_word(addresses[index], memory.peek_word(addresses[index] << 2));
    model.checkpoint();
  endfunction

  function automatic void set_memory(int shortest, int longest, int short_percent,
                                     int ready_percent);
    memory.latency_min = shortest;
    memory.latency_max = longest;
    memory.short_percent = short_percent;
    memory.request_ready_percent = ready_percent;
  endfunction

  // random traffic
  function automatic void random_instruction(bit variant_c, int error_percent);
    int warp = random.range(0, NUM_WARPS - 1);
    int kind = random.range(0, 99);
    int pattern = random.range(0, 99);
    int set = random.range(0, 3) * (L1_SETS / 4) + 1;
    int unsigned base = address_of_line(line_in_set(set, random.range(0, 2 * L1_WAYS - 1)),
                                        random.percent(70) ? 0 : random.range(0, NUM_LANES - 1));
    mask_t active;
    int unsigned address[];
    logic [31:0] data[];
    logic [OPCODE_W-1:0] opcode;
    if (kind < error_percent) opcode = 8'(random.range(2, 255));
    else if (kind < 55) opcode = OPCODE_LW;
    else opcode = OPCODE_SW;

    case (random.range(0, 4))
      0: active = full_mask();
      1: begin
        active = '0;
        active[random.range(0, ROWS-1)*NUM_LANES+:NUM_LANES] = '1;
      end
      2: begin
        for (int thread = 0; thread < WARP_WIDTH; thread++) active[thread] = random.percent(30);
      end
      3: begin
        active = '0;
        active[random.range(0, WARP_WIDTH - 1)] = 1'b1;
      end
      default: begin
        for (int thread = 0; thread < WARP_WIDTH; thread++) active[thread] = random.percent(75);
      end
    endcase
    if (active == '0) active[0] = 1'b1;

    random_data(data);
    if (pattern < 40) unit_stride(base, address);
    else if (pattern < 55) broadcast(base + random.range(0, 3), address);
    else begin
      address = new[WARP_WIDTH];
      foreach (address[thread]) begin
        int other_set = random.range(0, 3) * (L1_SETS / 4) + 1;
        address[thread] = pattern < 80 ?
            address_of_line(line_in_set(other_set, random.range(0, 2 * L1_WAYS - 1)),
                            random.range(0, NUM_LANES - 1)) + random.range(0, 3) :
            (base & ~(LINE_BYTES - 1)) + 4 * random.range(0, NUM_LANES - 1) + random.range(0, 3);
      end
    end
    queue_instruction(variant_c, opcode, warp, random.range(0, NUM_REGS - 1),
                      opcode != OPCODE_SW && random.percent(90), random.percent(50) ? 0 :
                      random.range(-64, 64), active, address, data);

    // an empty sub-warp now and then, which the issue stage never sends but the unit takes
    if (random.percent(1)) begin
      int unsigned lane_address[] = new[NUM_LANES];
      logic [31:0] lane_data[] = new[NUM_LANES];
      queue_lanes(random.percent(50) ? OPCODE_LW : OPCODE_SW, warp, '0, lane_address, lane_data);
    end
  endfunction

  // once per test, because a line loaded again behind the unit may still be held in the cache
  task automatic preload_region();
    if (region_loaded) return;
    region_loaded = 1'b1;
    for (int set_index = 0; set_index < 4; set_index++)
    for (int index = 0; index < 2 * L1_WAYS + 1; index++)
    preload_line(line_in_set(set_index * (L1_SETS / 4) + 1, index));
  endtask

  task automatic run_random(bit variant_c, int count, int error_percent, int ready_percent);
    preload_region();
    set_memory(1, 300, 30, ready_percent);
    memory.read_error_percent = error_percent;
    memory.write_error_percent = error_percent;
    writeback_ready_percent = ready_percent;
    dispatch_gap_percent = 30;
    for (int instruction = 0; instruction < count && !traffic_stop; instruction++) begin
      random_instruction(variant_c, error_percent);
      while (send_queue.size() > 8 && !traffic_stop) @(negedge clk);
      if (random.percent(2)) wait_cycles(random.range(1, 400));
    end
    if (!traffic_stop) wait_records();
    memory.read_error_percent = 0;
    memory.write_error_percent = 0;
  endtask

  task automatic test_random(bit variant_c);
    run_random(variant_c, instructions, 0, 70);
    finish_test();
  endtask

  task automatic test_random_errors();
    run_random(random.percent(50), instructions, 3, 70);
    finish_test();
  endtask

  task automatic test_random_backpressure();
    run_random(random.percent(50), instructions / 2, 0, 25);
    finish_test();
  endtask

  // directed cases
  task automatic test_one_lane();
    int unsigned line = line_in_set(3, 0);
    preload_line(line);
    set_memory(20, 40, 0, 100);
    queue_one(OPCODE_LW, 1, 5, address_of_line(line, 7));
    wait_records();
    queue_one(OPCODE_LW, 1, 5, address_of_line(line, 7));
    queue_one(OPCODE_SW, 2, 0, address_of_line(line, 3), 32'h1234_5678);
    queue_one(OPCODE_LW, 3, 15, address_of_line(line, 3));
    queue_one(OPCODE_SW, 2, 9, address_of_line(line_in_set(4, 0), 2), 32'h0bad_cafe);
    queue_one(OPCODE_LW, 4, 9, address_of_line(line_in_set(4, 0), 2));
    wait_records();
    finish_test();
  endtask

  task automatic test_sixteen_lines();
    int unsigned address[] = new[NUM_LANES];
    int unsigned accesses;
    logic [31:0] data[] = new[NUM_LANES];
    foreach (address[lane]) begin
      preload_line(line_in_set(lane, 1));
      address[lane] = address_of_line(line_in_set(lane, 1), (lane * 5) % NUM_LANES);
      data[lane] = random.next();
    end
    set_memory(50, 150, 20, 100);
    queue_lanes(OPCODE_LW, 0, '1, address, address_data(address));
    queue_lanes(OPCODE_SW, 1, '1, address, data);
    queue_lanes(OPCODE_LW, 2, '1, address, address_data(address));
    wait_records();
    read_counter(CSR_ACCESSES, accesses);
    if (accesses != 3 * NUM_LANES)
      log.error($sformatf("ACCESSES %0d for three sub-warps on %0d lines", accesses, NUM_LANES));
    finish_test();
  endtask

  task automatic test_one_word();
    int unsigned address[] = new[NUM_LANES];
    logic [31:0] data[] = new[NUM_LANES];
    int unsigned line = line_in_set(6, 2);
    preload_line(line);
    set_memory(30, 60, 0, 100);
    foreach (address[lane]) begin
      address[lane] = address_of_line(line, 9) + lane % 4;
      data[lane] = 32'hc0de_0000 + lane;
    end
    queue_lanes(OPCODE_LW, 0, '1, address, address_data(address));
    queue_lanes(OPCODE_SW, 1, '1, address, data);
    queue_lanes(OPCODE_LW, 2, '1, address, address_data(address));
    wait_records();
    queue_lanes(OPCODE_LW, 3, '1, address, address_data(address));
    queue_lanes(OPCODE_SW, 4, 16'h8421, address, data);
    queue_lanes(OPCODE_LW, 5, 16'h1248, address, address_data(address));
    wait_records();
    finish_test();
  endtask

  task automatic test_variant_c_rows();
    set_memory(1, 120, 30, 80);
    writeback_ready_percent = 80;
    dispatch_gap_percent = 20;
    preload_region();
    for (int instruction = 0; instruction < 64; instruction++) begin
      mask_t active;
      int unsigned address[];
      logic [31:0] data[];
      int unsigned base = address_of_line(line_in_set(1 + 4 * random.range(0, 3), random.range(
                                          0, L1_WAYS)), 0);
      for (int thread = 0; thread < WARP_WIDTH; thread++) active[thread] = random.percent(40);
      active[random.range(0, WARP_WIDTH - 1)] = 1'b1;
      if (instruction % 3 == 0) broadcast(base + 8, address);
      else unit_stride(base, address);
      random_data(data);
      queue_instruction(1'b1, (instruction % 4 == 1) ? OPCODE_SW : OPCODE_LW, instruction %
                        NUM_WARPS, instruction % NUM_REGS, 1'b1, 0, active, address, data);
    end
    wait_records();
    finish_test();
  endtask

  task automatic test_mshrs_full();
    int unsigned stalls;
    set_memory(200, 300, 0, 100);
    for (int index = 0; index < NUM_MSHRS + 4; index++) begin
      preload_line(line_in_set(index % L1_SETS, index / L1_SETS));
      queue_one(OPCODE_LW, index % NUM_WARPS, index % NUM_LANES,
                address_of_line(line_in_set(index % L1_SETS, index / L1_SETS), index % NUM_LANES));
    end
    wait_records();
    if (reads_outstanding_max != NUM_MSHRS)
      log.error($sformatf("at most %0d reads outstanding with %0d misses queued, NUM_MSHRS is %0d",
                          reads_outstanding_max, NUM_MSHRS + 4, NUM_MSHRS));
    read_counter(CSR_STALL_MSHRS, stalls);
    if (stalls == 0) log.error("STALL_MSHRS is zero after more misses than MSHRs");
    finish_test();
  endtask

  task automatic test_targets_full();
    int unsigned line = line_in_set(9, 0);
    int unsigned stalls;
    int unsigned merges;
    preload_line(line);
    set_memory(300, 300, 0, 100);
    for (int index = 0; index < MSHR_TARGETS + 3; index++)
    queue_one(OPCODE_LW, index % NUM_WARPS, index % NUM_LANES,
              address_of_line(line, (index * 3) % NUM_LANES));
    wait_records();
    if (memory.reads_of_line(line) > 2)
      log.error($sformatf("%0d reads of a line that %0d loads waited on",
                          memory.reads_of_line(line), MSHR_TARGETS + 3));
    read_counter(CSR_STALL_TARGETS, stalls);
    if (stalls == 0) log.error("STALL_TARGETS is zero after more loads than MSHR_TARGETS on one read");
    read_counter(CSR_MERGES, merges);
    if (merges < MSHR_TARGETS - 1)
      log.error($sformatf("MERGES %0d with %0d loads on one outstanding read", merges,
                          MSHR_TARGETS + 3));
    finish_test();
  endtask

  task automatic test_ways_pending();
    int unsigned stalls;
    int set = 12;
    set_memory(200, 250, 0, 100);
    for (int index = 0; index < L1_WAYS + 2; index++) begin
      preload_line(line_in_set(set, index));
      queue_one(OPCODE_LW, index, index % NUM_LANES, address_of_line(line_in_set(set, index), 4));
    end
    wait_records();
    if (reads_outstanding_max > L1_WAYS)
      log.error($sformatf("%0d reads outstanding in one set of %0d ways", reads_outstanding_max,
                          L1_WAYS));
    read_counter(CSR_STALL_WAYS, stalls);
    if (stalls == 0) log.error("STALL_WAYS is zero after more misses than ways in one set");
    finish_test();
  endtask

  task automatic test_slots_full();
    int unsigned line = line_in_set(2, 3);
    logic [31:0] status;
    preload_line(line);
    set_memory(10, 20, 0, 100);
    queue_one(OPCODE_LW, 0, 0, address_of_line(line, 0));
    wait_records();
    writeback_ready_percent = 0;
    for (int index = 0; index < NUM_SLOTS + 4; index++)
    queue_one(OPCODE_LW, index % NUM_WARPS, index % NUM_LANES, address_of_line(line, index % NUM_LANES));
    wait_cycles(300);
    if (model.in_flight.size() != NUM_SLOTS)
      log.error($sformatf("%0d sub-warps accepted with writeback held, NUM_SLOTS is %0d",
                          model.in_flight.size(), NUM_SLOTS));
    csr_read(CSR_STATUS, status);
    if (!status[STATUS_BUSY] || status[STATUS_DRAINED])
      log.error($sformatf("STATUS 0x%0h with every slot taken", status));
    writeback_ready_percent = 60;
    wait_records();
    finish_test();
  endtask

  task automatic test_queue_full();
    int unsigned stalls;
    set_memory(5, 10, 0, 0);
    for (int index = 0; index < MEM_QUEUE_DEPTH + 6; index++)
    queue_one(OPCODE_SW, index % NUM_WARPS, index % NUM_LANES,
              address_of_line(line_in_set(20 + index, 0), index % NUM_LANES), random.next());
    wait_cycles(200);
    if (memory.writes_total != 0) log.error("a write was taken while mem_request_ready was low");
    read_counter(CSR_STALL_QUEUE, stalls);
    if (stalls == 0) log.error("STALL_QUEUE is zero with the request queue full");
    memory.request_ready_percent = 100;
    wait_records();
    finish_test();
  endtask

  // stores faster than the memory acknowledges them, up to the bound on owed acknowledges
  task automatic test_writes_outstanding();
    set_memory(1200, 1200, 0, 100);
    for (int index = 0; index < WRITES_OUTSTANDING_MAX + 40; index++)
    queue_one(OPCODE_SW, index % NUM_WARPS, index % NUM_LANES,
              address_of_line(line_in_set(index % L1_SETS, index / L1_SETS), index % NUM_LANES),
              random.next());
    wait_records();
    wait_status_bit(STATUS_DRAINED, 1'b1, 2000);
    if (memory.writes_outstanding_max != WRITES_OUTSTANDING_MAX)
      log.error($sformatf("at most %0d writes outstanding with %0d stores queued, the bound is %0d",
                          memory.writes_outstanding_max, WRITES_OUTSTANDING_MAX + 40,
                          WRITES_OUTSTANDING_MAX));
    finish_test();
  endtask

  // a load hit, a store miss and an illegal opcode in three consecutive cycles
  task automatic test_back_to_back();
    int unsigned line = line_in_set(30, 0);
    int unsigned other = line_in_set(31, 0);
    preload_line(line);
    preload_line(other);
    set_memory(5, 10, 0, 100);
    queue_one(OPCODE_LW, 0, 0, address_of_line(line, 0));
    wait_records();
    wait_cycles(20);
    accept_cycles.delete();
    measuring = 1'b1;
    queue_one(OPCODE_LW, 1, 3, address_of_line(line, 3));
    queue_one(OPCODE_SW, 2, 4, address_of_line(other, 4), 32'h5a5a_0004);
    send_queue.push_back(send_queue[0]);
    send_queue[2].opcode = OPCODE_ILLEGAL_LOW;
    send_queue[2].tag.warp = 3;
    wait_records();
    measuring = 1'b0;
    if (accept_cycles.size() != 3 || accept_cycles[2] - accept_cycles[0] != 2)
      log.error("the three sub-warps were not taken in consecutive cycles by an idle unit");
    queue_one(OPCODE_LW, 4, 4, address_of_line(other, 4));
    wait_records();
    finish_test();
  endtask

  // loads and stores of sixteen warps on one line, then reads in barrier order
  task automatic test_barrier_order();
    int unsigned line = line_in_set(40, 1);
    int unsigned address[];
    logic [31:0] data[];
    preload_line(line);
    set_memory(1, 200, 30, 90);
    dispatch_gap_percent = 10;
    unit_stride(address_of_line(line, 0), address);
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      mask_t active = '0;
      active[NUM_LANES-1:0] = '1;
      random_data(data);
      queue_instruction(1'b0, OPCODE_LW, warp, 5, 1'b1, 0, active, address, data);
      active = '0;
      active[warp%NUM_LANES] = 1'b1;
      queue_instruction(1'b0, OPCODE_SW, warp, 0, 1'b0, 0, active, address, data);
    end
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      mask_t active = '0;
      active[warp%NUM_LANES] = 1'b1;
      queue_instruction(1'b0, OPCODE_LW, warp, 6, 1'b1, 0, active, address, data);
    end
    wait_records();
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      mask_t active = '0;
      active[NUM_LANES-1:0] = '1;
      queue_instruction(1'b0, OPCODE_LW, (warp + 1) % NUM_WARPS, 7, 1'b1, 0, active, address, data);
    end
    finish_test();
  endtask

  task automatic test_invalidate_misses();
    int unsigned held = line_in_set(50, 0);
    logic [31:0] status;
    logic [31:0] fresh = 32'hfeed_0001;
    longint accepted;
    preload_line(held);
    set_memory(150, 250, 0, 100);
    queue_one(OPCODE_LW, 0, 2, address_of_line(held, 2));
    wait_records();

    // the held line changes behind the unit, then misses go out and the cache is invalidated
    preload(address_of_line(held, 2), fresh);
    for (int index = 0; index < 8; index++) begin
      preload_line(line_in_set(52 + index, 0));
      queue_one(OPCODE_LW, index + 1, index, address_of_line(line_in_set(52 + index, 0), index));
    end
    while (send_queue.size() != 0 || dispatch_presenting ||
           memory.reads_outstanding() == 0 && model.in_flight.size() != 0)
      @(negedge clk);
    if (memory.reads_outstanding() == 0) log.error("no line read outstanding to invalidate under");
    csr_write(CSR_CONTROL, 32'h1);
    wait_cycles(2);
    if (dispatch_ready) log.error("dispatch_ready still high two cycles after CONTROL.INVALIDATE");
    accepted = model.accepted;
    queue_one(OPCODE_LW, 9, 2, address_of_line(held, 2));
    csr_read(CSR_STATUS, status);
    if (!status[STATUS_INVALIDATING])
      log.error("STATUS.INVALIDATING clear with line reads outstanding");

    // the next sub-warp is taken only once every earlier record and read has returned
    while (model.accepted == accepted) @(negedge clk);
    if (model.in_flight.size() != 1 || memory.reads_outstanding() != 0)
      log.error($sformatf("a sub-warp was taken during the invalidation, with %0d records and %0d reads outstanding",
                          model.in_flight.size() - 1, memory.reads_outstanding()));
    wait_status_bit(STATUS_INVALIDATING, 1'b0, 10);
    wait_records();
    if (memory.reads_of_line(held) != 2)
      log.error($sformatf("%0d reads of the held line, expected 2 (before and after the invalidation)",
                          memory.reads_of_line(held)));
    finish_test();
  endtask

  task automatic expect_error_record(logic [2:0] cause, logic [31:0] address, bit overflow);
    csr_expect(CSR_ERROR_STATUS, {25'd0, cause, 2'b00, overflow, 1'b1}, "ERROR_STATUS");
    csr_expect(CSR_ERROR_ADDRESS, address, "ERROR_ADDRESS");
  endtask

  task automatic clear_errors();
    csr_write(CSR_ERROR, 32'hf);
    csr_write(CSR_ERROR_STATUS, 32'h3);
    expected_errors = '0;
    csr_expect(CSR_ERROR, 32'h0, "ERROR after write-one-to-clear");
    csr_expect(CSR_ERROR_STATUS, 32'h0, "ERROR_STATUS after write-one-to-clear");
    wait_cycles(2);
    if (irq) log.error("irq high with every error bit clear");
  endtask

  task automatic test_err_read();
    int unsigned line = line_in_set(60, 0);
    int unsigned address[] = new[NUM_LANES];
    preload_line(line);
    set_memory(20, 40, 0, 100);
    memory.read_error_percent = 100;
    foreach (address[lane]) address[lane] = address_of_line(line, lane);
    queue_lanes(OPCODE_LW, 0, '1, address, address_data(address));
    wait_records();
    memory.read_error_percent = 0;
    if (last_record.data != '0) log.error("a load answered with a read error returned data");
    expect_error_record(CAUSE_READ, address_of_line(line, 0), 1'b0);
    csr_expect(CSR_ERROR, 32'h1 << ERROR_READ, "ERROR");
    wait_cycles(2);
    if (!irq) log.error("irq low with ERROR.READ set and enabled");

    // the line was not kept, and a second error sets the overflow bit
    queue_lanes(OPCODE_LW, 1, '1, address, address_data(address));
    send_queue.push_back(send_queue[0]);
    send_queue[1].opcode = OPCODE_ILLEGAL_HIGH;
    send_queue[1].tag.warp = 2;
    wait_records();
    if (memory.reads_of_line(line) != 2)
      log.error($sformatf("%0d reads of a line whose first read failed, expected 2",
                          memory.reads_of_line(line)));
    expect_error_record(CAUSE_READ, address_of_line(line, 0), 1'b1);
    csr_expect(CSR_ERROR, (32'h1 << ERROR_READ) | (32'h1 << ERROR_OPCODE), "ERROR");

    // interrupt enables
    csr_write(CSR_IRQ_ENABLE, 32'h0);
    wait_cycles(2);
    if (irq) log.error("irq high with IRQ_ENABLE zero");
    csr_write(CSR_IRQ_ENABLE, 32'h1 << ERROR_OPCODE);
    wait_cycles(2);
    if (!irq) log.error("irq low with ERROR.OPCODE set and enabled");
    clear_errors();
    csr_write(CSR_IRQ_ENABLE, 32'hf);
    finish_test();
  endtask

  task automatic test_err_write();
    int unsigned line = line_in_set(61, 0);
    set_memory(20, 40, 0, 100);
    memory.write_error_percent = 100;
    queue_one(OPCODE_SW, 0, 0, address_of_line(line, 1), 32'h7777_0001);
    wait_records();
    wait_status_bit(STATUS_DRAINED, 1'b1, 100);
    memory.write_error_percent = 0;
    expect_error_record(CAUSE_WRITE, 32'h0, 1'b0);
    csr_expect(CSR_ERROR, 32'h1 << ERROR_WRITE, "ERROR");
    wait_cycles(2);
    if (!irq) log.error("irq low with ERROR.WRITE set and enabled");
    clear_errors();
    finish_test();
  endtask

  task automatic test_err_stray_read();
    int unsigned line = line_in_set(62, 0);
    preload_line(line);
    set_memory(100, 150, 0, 100);

    // first with the unit idle, then while misses are outstanding
    memory.inject_stray_read();
    wait_cycles(20);
    expect_error_record(CAUSE_PROTOCOL, 32'h0, 1'b0);
    csr_expect(CSR_ERROR, 32'h1 << ERROR_PROTOCOL, "ERROR");
    clear_errors();
    for (int index = 0; index < 4; index++)
    queue_one(OPCODE_LW, index, index, address_of_line(line_in_set(62 + index, 0), index));
    while (memory.reads_outstanding() == 0 &&
           (send_queue.size() != 0 || dispatch_presenting || model.in_flight.size() != 0))
      @(negedge clk);
    if (memory.reads_outstanding() == 0) log.error("no line read outstanding for the stray response");
    memory.inject_stray_read();
    wait_records();
    expect_error_record(CAUSE_PROTOCOL, 32'h0, 1'b0);
    finish_test();
  endtask

  // Misses wait in the request queue while the memory side takes no request, so no read is
  // outstanding, and a read response naming any MSHR is stray, also one allocated to a miss.
  task automatic test_err_stray_read_queued();
    int guard;
    int unsigned injected;
    logic [31:0] errors;
    set_memory(20, 40, 0, 0);
    for (int index = 0; index < 4; index++) begin
      preload_line(line_in_set((40 + index) % L1_SETS, 1));
      queue_one(OPCODE_LW, index, index,
                address_of_line(line_in_set((40 + index) % L1_SETS, 1), index));
    end
    guard = 0;
    while (!mem_request_valid && guard < 200) begin
      @(negedge clk);
      guard++;
    end
    if (!mem_request_valid) log.error("no line read presented");
    wait_cycles(20);

    for (int mshr = 0; mshr < NUM_MSHRS; mshr++) begin
      injected = memory.injected_total;
      memory.inject_stray_read(mshr);
      guard = 0;
      while (memory.injected_total == injected && guard < 100) begin
        @(negedge clk);
        guard++;
      end
      if (memory.injected_total == injected) log.error("the stray read response is never taken");
      wait_cycles(4);
      csr_read(CSR_ERROR, errors);
      if (!errors[ERROR_PROTOCOL])
        log.error($sformatf("read response for MSHR %0d, whose read was never taken, raised no PROTOCOL error",
                            mshr));
      clear_errors();
    end
    if (memory.reads_total != 0) log.error("a line read was taken while mem_request_ready was low");
    finish_test();
  endtask

  task automatic test_err_stray_acknowledge();
    set_memory(20, 40, 0, 100);
    memory.inject_stray_acknowledge();
    wait_cycles(20);
    expect_error_record(CAUSE_PROTOCOL, 32'h0, 1'b0);
    csr_expect(CSR_ERROR, 32'h1 << ERROR_PROTOCOL, "ERROR");
    clear_errors();

    // the count of owed acknowledges is unchanged, so a later write completes normally
    queue_one(OPCODE_SW, 0, 0, address_of_line(line_in_set(63, 0), 0), 32'h1);
    wait_records();
    finish_test();
  endtask

  task automatic test_err_opcode();
    int unsigned line = line_in_set(44, 0);
    int unsigned reads;
    int unsigned writes;
    preload_line(line);
    set_memory(10, 20, 0, 100);
    reads = memory.reads_total;
    writes = memory.writes_total;
    for (int index = 0; index < 6; index++) begin
      int unsigned address[] = new[NUM_LANES];
      foreach (address[lane]) address[lane] = address_of_line(line, lane);
      queue_lanes(index == 0 ? OPCODE_ILLEGAL_LOW : index == 1 ? OPCODE_ILLEGAL_HIGH :
                  8'(random.range(2, 255)), index, '1, address, address_data(address));
      send_queue[send_queue.size()-1].tag.dst_valid = index[0];
    end
    wait_records();
    if (memory.reads_total != reads || memory.writes_total != writes)
      log.error("an illegal opcode reached memory");
    expect_error_record(CAUSE_OPCODE, 32'h0, 1'b1);
    csr_expect(CSR_ERROR, 32'h1 << ERROR_OPCODE, "ERROR");
    finish_test();
  endtask

  task automatic test_reset_alone();
    run_random(1'b0, 200, 0, 80);
    finish_test();
    apply_reset(3);
    release_reset();
    clear_expected_counts();
    csr_expect(CSR_STATUS, 32'h1 << STATUS_DRAINED, "STATUS after reset");
    csr_expect(CSR_ERROR, 32'h0, "ERROR after reset");
    csr_expect(CSR_ERROR_STATUS, 32'h0, "ERROR_STATUS after reset");
    csr_expect(CSR_IRQ_ENABLE, 32'hf, "IRQ_ENABLE after reset");
    csr_expect(CSR_LOADS, 32'h0, "LOADS after reset");
    csr_expect(CSR_STORES, 32'h0, "STORES after reset");
    csr_expect(CSR_MISSES, 32'h0, "MISSES after reset");
    run_random(1'b1, 200, 0, 80);
    finish_test();
  endtask

  task automatic test_reset_traffic();
    for (int round = 0; round < 3; round++) begin
      int stop_after = random.range(300, 3000);
      fork
        begin
          wait_cycles(stop_after);
          traffic_stop = 1'b1;
        end
      join_none
      run_random(round[0], 400, 2, 70);
      while (!traffic_stop) @(negedge clk);
      traffic_stop = 1'b0;
      log.note($sformatf("reset under traffic, %0d sub-warps in flight", model.in_flight.size()));
      apply_reset(random.range(1, 4));
      memory.read_error_percent = 0;
      memory.write_error_percent = 0;
      release_reset();
      resync_after_reset();
      clear_expected_counts();
      wait_cycles(random.range(0, 2));
    end
    run_random(1'b0, 300, 0, 70);
    finish_test();
  endtask

  // a sub-warp, an APB read and a response presented in the first cycle after reset
  task automatic test_reset_first_cycle();
    int unsigned line = line_in_set(33, 0);
    logic [31:0] id;
    logic error;
    int wait_states;
    preload_line(line);
    set_memory(10, 20, 0, 100);
    queue_one(OPCODE_LW, 0, 0, address_of_line(line, 0));
    wait_records();
    apply_reset(3);
    dispatch_during_reset = 1'b1;
    queue_one(OPCODE_LW, 1, 1, address_of_line(line, 1));
    memory.inject_stray_read();
    wait_cycles(2);
    release_reset();
    fork
      apb_transfer(1'b0, CSR_ID, '0, id, error, wait_states, 1'b1);
      begin
        wait_records();
        if (last_accept_cycle != release_cycle + 1)
          log.error($sformatf("the sub-warp presented at reset release was taken %0d cycles later",
                              last_accept_cycle - release_cycle));
      end
      begin
        @(negedge clk);
        if (!mem_response_valid || !mem_response_ready)
          log.error("the response presented at reset release was not taken one cycle later");
      end
    join
    dispatch_during_reset = 1'b0;
    if (id != 32'h475a_4c53 || error || wait_states != 1)
      log.error($sformatf("ID read in the first cycle after reset gave 0x%08h, pslverr %0d, %0d wait states",
                          id, error, wait_states));
    expect_error_record(CAUSE_PROTOCOL, 32'h0, 1'b0);

    // an APB read whose setup phase is the last cycle of reset and whose access phase is the
    // first cycle after it
    apply_reset(3);
    fork
      apb_transfer(1'b0, CSR_VERSION, '0, id, error, wait_states, 1'b1);
      begin
        @(posedge clk);
        @(negedge clk);
        release_reset();
      end
    join
    if (id != 32'h0001_0000 || error || wait_states != 1)
      log.error($sformatf("VERSION read across reset release gave 0x%08h, pslverr %0d, %0d wait states",
                          id, error, wait_states));
    finish_test();
  endtask

  task automatic test_csr_basic();
    logic [CSR_ADDR_W-1:0] unmapped[5] = '{12'h018, 12'h03c, 12'h074, 12'h002, 12'hffc};
    logic [CSR_ADDR_W-1:0] counters[6] = '{CSR_LOADS, CSR_STORES, CSR_ACCESSES, CSR_HITS,
                                           CSR_MERGES, CSR_MISSES};
    logic [31:0] value;
    logic error;
    int wait_states;
    csr_expect(CSR_ID, 32'h475a_4c53, "ID");
    csr_expect(CSR_VERSION, 32'h0001_0000, "VERSION");
    csr_expect(CSR_CONFIG0, {8'(MSHR_TARGETS), 8'(NUM_MSHRS), 8'(L1_WAYS), 8'(L1_SETS)}, "CONFIG0");
    csr_expect(CSR_CONFIG1, {8'(NUM_WARPS), 8'(NUM_LANES), 8'(MEM_QUEUE_DEPTH), 8'(NUM_SLOTS)},
               "CONFIG1");
    csr_expect(CSR_CONTROL, 32'h0, "CONTROL");
    csr_expect(CSR_STATUS, 32'h1 << STATUS_DRAINED, "STATUS when idle");
    csr_expect(CSR_IRQ_ENABLE, 32'hf, "IRQ_ENABLE");
    csr_write(CSR_ID, 32'hffff_ffff);
    csr_expect(CSR_ID, 32'h475a_4c53, "ID after a write");
    csr_write(CSR_IRQ_ENABLE, 32'hffff_fff5);
    csr_expect(CSR_IRQ_ENABLE, 32'h5, "IRQ_ENABLE");
    csr_write(CSR_IRQ_ENABLE, 32'hf);
    foreach (unmapped[index]) begin
      logic [CSR_ADDR_W-1:0] address = unmapped[index];
      apb_transfer(1'b0, address, '0, value, error, wait_states);
      if (!error || value != 0)
        log.error($sformatf("read of unmapped 0x%03h: pslverr %0d, data 0x%08h", address, error,
                            value));
    end

    // counters count traffic, and any write clears them
    run_random(1'b0, 100, 0, 100);
    finish_test();
    foreach (counters[index]) begin
      logic [CSR_ADDR_W-1:0] address = counters[index];
      csr_write(address, 32'h1234_5678);
      csr_expect(address, 32'h0, $sformatf("counter 0x%03h after a write", address));
    end
    clear_expected_counts();
    run_random(1'b1, 100, 0, 100);
    finish_test();
  endtask

  // targets
  task automatic warm_lines(int count);
    set_memory(10, 30, 0, 100);
    for (int index = 0; index < count; index++) begin
      int unsigned address[] = new[NUM_LANES];
      preload_line(line_in_set(index % L1_SETS, 0));
      foreach (address[lane]) address[lane] = address_of_line(line_in_set(index % L1_SETS, 0), lane);
      queue_lanes(OPCODE_LW, index % NUM_WARPS, '1, address, address_data(address));
    end
    wait_records();
  endtask

  task automatic test_perf_hit_rate();
    int count = 1000;
    real rate_in;
    real rate_out;
    warm_lines(L1_SETS);
    wait_cycles(20);
    dispatch_gap_percent = 0;
    writeback_ready_percent = 100;
    accept_cycles.delete();
    return_cycles.delete();
    measuring = 1'b1;
    for (int index = 0; index < count; index++) begin
      int unsigned address[] = new[NUM_LANES];
      foreach (address[lane]) address[lane] = address_of_line(line_in_set(index % L1_SETS, 0), lane);
      queue_lanes(OPCODE_LW, index % NUM_WARPS, '1, address, address_data(address));
    end
    wait_records();
    measuring = 1'b0;
    rate_in = real'(count - 1) / real'(accept_cycles[count-1] - accept_cycles[0]);
    rate_out = real'(count - 1) / real'(return_cycles[count-1] - return_cycles[0]);
    $display("FIGURE hit_rate_in=%0.3f hit_rate_out=%0.3f", rate_in, rate_out);
    if (rate_in < 0.95 || rate_out < 0.95)
      log.error($sformatf("hit stream at %0.3f in and %0.3f out, below 0.95", rate_in, rate_out));
    finish_test();
  endtask

  task automatic test_perf_hit_latency();
    warm_lines(16);
    latency_max = 0;
    for (int index = 0; index < 16; index++) begin
      wait_cycles(20);
      queue_one(OPCODE_LW, index, index, address_of_line(line_in_set(index, 0), index));
      wait_records();
    end
    $display("FIGURE hit_latency=%0d", latency_max);
    if (latency_max > 8) log.error($sformatf("hit latency %0d cycles, above 8", latency_max));
    finish_test();
  endtask

  // full warps, unit-stride and broadcast, each distinct line read once
  task automatic test_perf_line_reads(bit variant_c);
    int unsigned lines[$];
    int worst = 0;
    set_memory(100, 300, 0, 100);
    dispatch_gap_percent = 0;
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      int unsigned address[];
      logic [31:0] data[];
      mask_t active;
      int unsigned base = address_of_line(line_in_set(warp * (WARP_WIDTH / NUM_LANES), 2), 0);
      if (warp % 2 == 0) unit_stride(base, address);
      else broadcast(base + 4 * warp, address);
      foreach (address[thread]) begin
        int unsigned line = address[thread] / LINE_BYTES;
        bit known = 1'b0;
        foreach (lines[index]) if (lines[index] == line) known = 1'b1;
        if (!known) begin
          lines.push_back(line);
          preload_line(line);
        end
      end
      random_data(data);
      active = full_mask();
      if (warp % 4 >= 2)
        for (int thread = 0; thread < WARP_WIDTH; thread++) active[thread] = random.percent(75);
      queue_instruction(variant_c, OPCODE_LW, warp, 1, 1'b1, 0, active, address, data);
    end
    wait_records();
    foreach (lines[index])
    if (memory.reads_of_line(lines[index]) > worst) worst = memory.reads_of_line(lines[index]);
    $display("FIGURE line_reads_max=%0d over %0d lines", worst, lines.size());
    if (worst != 1)
      log.error($sformatf("a line of a full-warp load was read %0d times", worst));
    finish_test();
  endtask

  // tests of the protocol models' cases; the path is from the repository root, where every
  // build runs, because the testbench file list names no include folder of dv/tb
  `include "dv/tb/gzws_lsu_model_tests.svh"

  task automatic run_test();
    case (test_name)
      "random_r": test_random(1'b0);
      "random_c": test_random(1'b1);
      "random_errors": test_random_errors();
      "random_backpressure": test_random_backpressure();
      "one_lane": test_one_lane();
      "sixteen_lines": test_sixteen_lines();
      "one_word": test_one_word();
      "variant_c_rows": test_variant_c_rows();
      "mshrs_full": test_mshrs_full();
      "targets_full": test_targets_full();
      "ways_pending": test_ways_pending();
      "slots_full": test_slots_full();
      "queue_full": test_queue_full();
      "writes_outstanding": test_writes_outstanding();
      "back_to_back": test_back_to_back();
      "barrier_order": test_barrier_order();
      "invalidate_misses": test_invalidate_misses();
      "err_read": test_err_read();
      "err_write": test_err_write();
      "err_stray_read": test_err_stray_read();
      "err_stray_read_queued": test_err_stray_read_queued();
      "err_stray_acknowledge": test_err_stray_acknowledge();
      "err_opcode": test_err_opcode();
      "reset_alone": test_reset_alone();
      "reset_traffic": test_reset_traffic();
      "reset_first_cycle": test_reset_first_cycle();
      "csr_basic": test_csr_basic();
      "perf_hit_rate": test_perf_hit_rate();
      "perf_hit_latency": test_perf_hit_latency();
      "perf_line_reads_r": test_perf_line_reads(1'b0);
      "perf_line_reads_c": test_perf_line_reads(1'b1);
      "model_install_meets_hit": test_model_install_meets_hit();
      "model_store_before_install": test_model_store_before_install();
      "model_store_in_install": test_model_store_in_install();
      "model_load_behind_store": test_model_load_behind_store();
      "model_store_pending_line": test_model_store_pending_line();
      "model_sixteen_warps_pending_line": test_model_sixteen_warps_pending_line();
      default: log.error({"unknown test ", test_name});
    endcase
  endtask

  // a failed test ends the run in the last final block, after the other parties have reported
  final begin
    if (!test_reported) $display("FAIL: simulation stopped before the test ended");
    if (!test_reported || log.error_count != 0) gzws_run_end_pkg::failures++;
    gzws_run_end_pkg::close();
  end

  initial begin
    gzws_run_end_pkg::parties++;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "random_r";
    if (!$value$plusargs("instructions=%d", instructions)) instructions = 1500;
    gzws_run_end_pkg::run_name = $sformatf("test %s seed %0d", test_name, seed);
    log = new();
    random = new(longint'(seed));
    model = new(NUM_LANES);
    memory.seed = seed;
    memory.latency_min = 100;
    memory.latency_max = 300;
    watchdog_limit = 400000;
    dispatch_gap_percent = 0;
    writeback_ready_percent = 100;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;

    // reset falls after time zero, so the asynchronous reset sees an edge from random state
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    apply_reset(5);
    release_reset();
    run_test();
    test_reported = 1'b1;
    if (log.error_count == 0) $display("PASS");
    else $display("FAIL: %s (%0d errors)", log.first_error, log.error_count);
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
