// records are passed whole and the issue-stage testbench is reached by hierarchical names
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
// the checks update their state in order within one edge, as a testbench process
/* verilator lint_off BLKSEQ */
module tb_gzws_cluster
  import gzws_pkg::*;
  import gzws_lsu_pkg::*;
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

  localparam int LSU = int'(UNIT_LSU);

  localparam logic [CSR_ADDR_W-1:0] LSU_ID = 12'h000;
  localparam logic [CSR_ADDR_W-1:0] LSU_STATUS = 12'h014;
  localparam logic [CSR_ADDR_W-1:0] LSU_ERROR_STATUS = 12'h020;
  localparam logic [CSR_ADDR_W-1:0] LSU_ERROR = 12'h030;
  localparam logic [CSR_ADDR_W-1:0] LSU_LOADS = 12'h040;
  localparam logic [CSR_ADDR_W-1:0] LSU_STORES = 12'h044;
  localparam logic [31:0] LSU_ID_VALUE = 32'h475A_4C53;
  localparam int STATUS_BUSY = 0;
  localparam int STATUS_INVALIDATING = 1;
  localparam int STATUS_DRAINED = 2;

  // cycles the unit may take to drain after the last warp is done
  localparam int DRAIN_LIMIT = 20000;

  // issue stage with the unit models on the ALU, MUL and SFU ports
  tb_gzws_top #(
      .NUM_WARPS        (NUM_WARPS),
      .WARP_WIDTH       (WARP_WIDTH),
      .NUM_LANES        (NUM_LANES),
      .NUM_BANKS        (NUM_BANKS),
      .NUM_COLLECTORS   (NUM_COLLECTORS),
      .NUM_REGS         (NUM_REGS),
      .STACK_DEPTH      (STACK_DEPTH),
      .GROUP_SIZE       (GROUP_SIZE),
      .VARIANT          (VARIANT),
      .GROUP_WAIT_LIMIT (GROUP_WAIT_LIMIT),
      .CREDIT_WAIT_LIMIT(CREDIT_WAIT_LIMIT),
      .STANDALONE       (1'b0),
      .EXTERNAL_LSU     (1'b1)
  ) issue ();

  logic clk;
  logic rst_n;
  // the memory model samples its reset at the clock as well
  /* verilator lint_off SYNCASYNCNET */
  logic memory_rst_n;
  /* verilator lint_on SYNCASYNCNET */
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

  // LSU port of the issue stage
  assign clk = issue.clk;
  assign rst_n = issue.rst_n;
  assign dispatch_valid = issue.dispatch_valid[LSU];
  assign dispatch_subwarp = issue.dispatch_subwarp[LSU];
  assign writeback_ready = issue.writeback_ready[LSU];

  // The memory model checks the request port at the reset edge itself, so its reset follows
  // one time unit later, when the unit's outputs have left their random initial values. Both
  // edges stay within the cycle.
  assign #1 memory_rst_n = rst_n;

  // Not always_comb, because the issue-stage testbench drives the other units' bits of these
  // vectors from its own process.
  always @* begin
    issue.dispatch_ready[LSU]   = dispatch_ready;
    issue.writeback_valid[LSU]  = writeback_valid;
    issue.writeback_record[LSU] = writeback_record;
  end

  gzws_lsu #(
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
  ) lsu (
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
  ) memory (
      .clk(clk),
      .rst_n(memory_rst_n),
      .mem_request_valid(mem_request_valid),
      .mem_request_ready(mem_request_ready),
      .mem_request(mem_request),
      .mem_response_valid(mem_response_valid),
      .mem_response_ready(mem_response_ready),
      .mem_response(mem_response)
  );

  // Memory in the order the unit accepts sub-warps. A word that several lanes of one store
  // wrote with different values is loose: any of them may be read back or left in memory.
  data_t shadow[int unsigned];
  bit loose[int unsigned];
  bit written[int unsigned];

  // lines that loads accepted since the start read, and the line reads sent to memory
  bit load_lines[int unsigned];
  int line_reads;

  // sub-warps in the unit, per warp, with the record each must return
  dispatch_t outstanding_subwarp[NUM_WARPS][$];
  writeback_t outstanding_record[NUM_WARPS][$];
  lanes_t outstanding_loose[NUM_WARPS][$];

  int loads;
  int stores;
  int illegal;
  int records;
  int loose_lanes;
  longint cycle;
  int watchdog_limit;
  bit writeback_waiting;
  writeback_t writeback_held;
  bit apb_busy;
  bit finished;
  bit reset_seen;

  always @(posedge clk) cycle++;

  function automatic void error(string message);
    issue.log.error({"cluster: ", message});
  endfunction

  function automatic int unsigned word_of(dispatch_t subwarp, int lane);
    data_t address;
    address = subwarp.operand[0][lane] + subwarp.imm;
    return int'(address >> 2);
  endfunction

  function automatic void forget_traffic();
    foreach (outstanding_subwarp[warp]) begin
      outstanding_subwarp[warp].delete();
      outstanding_record[warp].delete();
      outstanding_loose[warp].delete();
    end
    loads = 0;
    load_lines.delete();
    line_reads = 0;
    stores = 0;
    illegal = 0;
    writeback_waiting = 1'b0;
  endfunction

  // memory knobs come from the kernel, and the LSU model's latency stands for the memory's
  task automatic configure_memory();
    int latency_min;
    int latency_max;
    latency_min = issue.kernel.knobs.get_int("memory_latency_min",
                                             issue.kernel.knobs.get_int("lsu_latency_min", 1));
    latency_max = issue.kernel.knobs.get_int("memory_latency_max",
                                             issue.kernel.knobs.get_int("lsu_latency_max", 200));
    if (latency_max < latency_min) latency_max = latency_min;
    memory.latency_min = latency_min;
    memory.latency_max = latency_max;
    memory.short_percent = issue.kernel.knobs.get_int("memory_short_percent", 10);
    memory.request_ready_percent = issue.kernel.knobs.get_int("memory_ready_percent", 90);
    memory.read_error_percent = 0;
    memory.write_error_percent = 0;
    memory.reorder = issue.kernel.knobs.get_int("memory_reorder", 1) != 0;
    memory.seed = issue.seed;
    watchdog_limit = 2 * issue.kernel.max_cycles + 100000;
  endtask

  // the kernel's initial memory, at each start of a kernel
  always begin
    @(issue.memory_loaded);
    configure_memory();
    memory.clear();
    shadow.delete();
    loose.delete();
    written.delete();
    forget_traffic();
    foreach (issue.unit_models[LSU].memory[address]) begin
      memory.load_word(address << 2, issue.unit_models[LSU].memory[address]);
      shadow[address] = issue.unit_models[LSU].memory[address];
    end
  end

  // sub-warp accepted: its effect on memory and the record it must return
  function automatic void on_dispatch(dispatch_t subwarp);
    writeback_t record;
    lanes_t record_loose;
    int warp;
    data_t stored[int unsigned];
    record = '0;
    record.tag = subwarp.tag;
    record.lane_valid = subwarp.lane_valid;
    record.lane_row = subwarp.lane_row;
    record.write = subwarp.opcode == OPCODE_SW ? 1'b0 : subwarp.tag.dst_valid;
    record_loose = '0;
    warp = int'(subwarp.tag.warp);
    if (subwarp.opcode == OPCODE_LW) loads++;
    if (subwarp.opcode == OPCODE_SW) stores++;
    if (op_of(subwarp.opcode) == OP_ILLEGAL) illegal++;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      int unsigned word;
      if (!subwarp.lane_valid[lane]) continue;
      word = word_of(subwarp, lane);
      if (subwarp.opcode == OPCODE_LW) begin
        load_lines[word/NUM_LANES] = 1'b1;
        record.data[lane] = shadow.exists(word) ? shadow[word] : '0;
        record_loose[lane] = loose.exists(word);
      end else if (subwarp.opcode == OPCODE_SW) begin
        if (stored.exists(word) && stored[word] != subwarp.operand[1][lane]) loose[word] = 1'b1;
        else if (!stored.exists(word) && loose.exists(word)) loose.delete(word);
        stored[word] = subwarp.operand[1][lane];
        shadow[word] = subwarp.operand[1][lane];
      end
    end
    outstanding_subwarp[warp].push_back(subwarp);
    outstanding_record[warp].push_back(record);
    outstanding_loose[warp].push_back(record_loose);
  endfunction

  function automatic bit record_matches(writeback_t seen, writeback_t expected, lanes_t skip);
    if (seen.tag != expected.tag || seen.lane_valid != expected.lane_valid ||
        seen.lane_row != expected.lane_row || seen.write != expected.write || seen.taken != '0)
      return 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++)
    if (!skip[lane] && seen.data[lane] != expected.data[lane]) return 1'b0;
    return 1'b1;
  endfunction

  // record taken: the oldest outstanding sub-warp of its warp whose record it is
  function automatic void on_record(writeback_t seen);
    int warp;
    int shape;
    int match;
    warp  = int'(seen.tag.warp);
    shape = -1;
    match = -1;
    records++;
    foreach (outstanding_record[warp][index]) begin
      writeback_t expected;
      expected = outstanding_record[warp][index];
      if (expected.tag != seen.tag || expected.lane_valid != seen.lane_valid ||
          expected.lane_row != seen.lane_row)
        continue;
      if (shape < 0) shape = index;
      if (record_matches(seen, expected, outstanding_loose[warp][index])) begin
        match = index;
        break;
      end
    end
    if (shape < 0) begin
      error($sformatf(
            "record of warp %0d (tag %p, lanes %h) matches no sub-warp in the unit",
            warp,
            seen.tag,
            seen.lane_valid
            ));
      return;
    end
    if (match < 0) begin
      writeback_t expected;
      dispatch_t  subwarp;
      match = shape;
      expected = outstanding_record[warp][match];
      subwarp = outstanding_subwarp[warp][match];
      if (seen.write != expected.write || seen.taken != '0)
        error($sformatf(
              "record of warp %0d pc %0d: write %b taken %h, expected write %b taken 0",
              warp,
              subwarp.pc,
              seen.write,
              seen.taken,
              expected.write
              ));
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (outstanding_loose[warp][match][lane] || seen.data[lane] == expected.data[lane])
          continue;
        error($sformatf(
              "record of warp %0d pc %0d lane %0d (word %h): data %h, expected %h",
              warp,
              subwarp.pc,
              lane,
              word_of(
                  subwarp, lane
              ) << 2,
              seen.data[lane],
              expected.data[lane]
              ));
      end
    end
    loose_lanes += $countones(outstanding_loose[warp][match]);
    outstanding_subwarp[warp].delete(match);
    outstanding_record[warp].delete(match);
    outstanding_loose[warp].delete(match);
  endfunction

  function automatic void on_request(mem_request_t request);
    if (!request.write) line_reads++;
    if (!request.write) return;
    for (int word = 0; word < NUM_LANES; word++)
    if (request.word_mask[word]) written[int'(request.line)*NUM_LANES+word] = 1'b1;
  endfunction

  // Outputs are sampled at the falling edge, after the models have driven the inputs. Nothing
  // is checked before the first reset, because the clock falls at time zero.
  always @(negedge clk) begin
    if (!rst_n) begin
      if (dispatch_ready || writeback_valid || mem_request_valid || mem_response_ready || apb_pready)
        error("a ready or valid output of the load-store unit is high in reset");
      forget_traffic();
      reset_seen = 1'b1;
    end else if (reset_seen) begin
      if (writeback_waiting && (!writeback_valid || writeback_record != writeback_held))
        error("writeback record withdrawn or changed before it was taken");
      writeback_waiting = writeback_valid && !writeback_ready;
      writeback_held = writeback_record;

      // a warp is done only after every record of its own has been taken
      if (issue.done_valid && outstanding_record[int'(issue.done.warp)].size() != 0)
        error($sformatf(
              "warp %0d done with %0d LSU records outstanding",
              issue.done.warp,
              outstanding_record[int'(issue.done.warp)].size()
              ));

      if (dispatch_valid && dispatch_ready) on_dispatch(dispatch_subwarp);
      if (writeback_valid && writeback_ready) on_record(writeback_record);
      if (mem_request_valid && mem_request_ready) on_request(mem_request);
      if (cycle > longint'(watchdog_limit)) begin
        error($sformatf("watchdog: no verdict after %0d cycles", watchdog_limit));
        $display("FAIL: %s", issue.log.first_error);
        $finish;
      end
    end
  end

  // apb
  task automatic apb_transfer(input logic write, input logic [CSR_ADDR_W-1:0] address,
                              input logic [31:0] write_data, output logic [31:0] read_data,
                              output logic apb_error, input bit now = 1'b0);
    int wait_cycles;
    wait (!apb_busy);
    apb_busy = 1'b1;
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
    wait_cycles = 0;
    forever begin
      @(negedge clk);
      if (apb_pready) break;
      wait_cycles++;
      if (wait_cycles > 16) begin
        error($sformatf("LSU APB access to %h never completes", address));
        break;
      end
    end
    read_data = apb_prdata;
    apb_error = apb_pslverr;
    @(posedge clk);
    #1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_busy = 1'b0;
  endtask

  task automatic csr_read(input logic [CSR_ADDR_W-1:0] address, output logic [31:0] data);
    logic apb_error;
    apb_transfer(1'b0, address, '0, data, apb_error);
    if (apb_error) error($sformatf("pslverr on LSU read of %h", address));
  endtask

  task automatic csr_expect(input logic [CSR_ADDR_W-1:0] address, input logic [31:0] expected,
                            input string name);
    logic [31:0] data;
    csr_read(address, data);
    if (data !== expected) error($sformatf("LSU %s reads %h, expected %h", name, data, expected));
  endtask

  // a register read in the first cycle after each reset
  always begin
    logic [31:0] data;
    logic apb_error;
    @(negedge rst_n);
    @(posedge rst_n);
    apb_transfer(1'b0, LSU_ID, '0, data, apb_error, 1'b1);
    if (apb_error || data != LSU_ID_VALUE)
      error($sformatf(
            "LSU read of ID in the first cycle after reset: %h, pslverr %b", data, apb_error));
  end

  // drain, then the memory image into the LSU model's array for the end-of-run checks
  task automatic drain();
    logic [31:0] status;
    longint start;
    start  = cycle;
    status = '0;
    while (!status[STATUS_DRAINED] && cycle - start < longint'(DRAIN_LIMIT))
      csr_read(LSU_STATUS, status);
    if (!status[STATUS_DRAINED]) begin
      error($sformatf("STATUS.DRAINED still clear %0d cycles after the last warp", cycle - start));
      return;
    end
    if (status[STATUS_BUSY] || status[STATUS_INVALIDATING])
      error($sformatf("STATUS reads %h when drained", status));
    issue.log.note($sformatf("cluster: LSU drained after %0d cycles", cycle - start));
    foreach (outstanding_record[warp])
      if (outstanding_record[warp].size() != 0)
        error($sformatf(
              "%0d records of warp %0d never returned", outstanding_record[warp].size(), warp));

    // illegal opcodes are the only errors, one each, so the second sets OVERFLOW
    csr_expect(LSU_ERROR, illegal > 0 ? 32'h1 << ERROR_OPCODE : 32'h0, "ERROR");
    csr_expect(LSU_ERROR_STATUS,
               illegal == 0 ? 32'h0 : {25'd0, CAUSE_OPCODE, 2'd0, illegal > 1, 1'b1},
               "ERROR_STATUS");
    csr_expect(LSU_LOADS, loads, "LOADS");
    csr_expect(LSU_STORES, stores, "STORES");
    check_line_reads();
    @(negedge clk);
    if (irq !== (illegal > 0))
      error($sformatf("LSU irq %b after %0d sub-warps with an illegal opcode", irq, illegal));
  endtask

  // a stream whose loads all miss reads each of its lines exactly once
  function automatic void check_line_reads();
    bit met;
    if (!issue.kernel.knobs.exists("check_line_reads")) return;
    met = line_reads == load_lines.size();
    $display("FIGURE line_reads=%0d lines=%0d %0s", line_reads, load_lines.size(),
             met ? "MET" : "MISSED");
    if (!met)
      gzws_run_end_pkg::miss(
          "line_reads", $sformatf(
          "%0d line reads for %0d distinct lines loaded", line_reads, load_lines.size()));
  endfunction

  function automatic void copy_word(int unsigned address);
    issue.unit_models[LSU].memory[address] = memory.peek_word(address << 2);
  endfunction

  function automatic void copy_image();
    int mismatches;
    issue.unit_models[LSU].memory.delete();
    issue.unit_models[LSU].memory_written.delete();
    foreach (issue.kernel.model.memory[address]) copy_word(address);
    foreach (issue.kernel.check_regions[index])
    for (int word = 0; word < issue.kernel.check_regions[index].count; word++)
    copy_word((issue.kernel.check_regions[index].address >> 2) + word);
    foreach (issue.kernel.digests[index])
    foreach (issue.kernel.digests[index].words[word])
    copy_word((issue.kernel.digests[index].address >> 2) + word);
    foreach (written[address]) begin
      copy_word(address);
      issue.unit_models[LSU].memory_written[address] = 1'b1;
    end

    // the image against the acceptance order at the port
    mismatches = 0;
    foreach (shadow[address]) begin
      if (loose.exists(address) || memory.peek_word(address << 2) == shadow[address]) continue;
      mismatches++;
      if (mismatches <= 10)
        error($sformatf(
              "memory %h holds %h, the stores accepted by the unit leave %h",
              address << 2,
              memory.peek_word(
                  address << 2
              ),
              shadow[address]
              ));
    end
    issue.log.note($sformatf(
                   "cluster: %0d loads and %0d stores accepted, %0d records checked, %0d lanes of loose words",
                   loads,
                   stores,
                   records,
                   loose_lanes
                   ));
  endfunction

  always begin
    wait (issue.memory_wanted);
    drain();
    copy_image();
    issue.memory_wanted = 1'b0;
    @(negedge clk);
  end

  final begin
    if (!finished) $display("FAIL: simulation stopped before the cluster test ended");
    if (!finished) gzws_run_end_pkg::failures++;
    gzws_run_end_pkg::close();
  end

  initial begin
    gzws_run_end_pkg::parties++;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_busy = 1'b0;
    cycle = 0;
    records = 0;
    loose_lanes = 0;
    watchdog_limit = 4000000;
    wait (issue.test_reported);
    finished = 1'b1;
    if (issue.log.error_count == 0 && memory.violations == 0) begin
      $display("PASS");
    end else begin
      if (memory.violations != 0)
        $display(
            "memory model: %0d violations, first: %s", memory.violations, memory.first_violation
        );
      $display("FAIL: %s (%0d errors)", issue.log.first_error, issue.log.error_count);
      gzws_run_end_pkg::failures++;
    end
    $finish;
  end

endmodule
/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
