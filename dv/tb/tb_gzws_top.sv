// records are passed whole and slot numbers are held in int variables, so parts go unread
/* verilator lint_off UNUSEDSIGNAL */
module tb_gzws_top
  import gzws_pkg::CSR_ADDR_W;
  import gzws_pkg::NUM_EXEC_UNITS;
  import gzws_pkg::data_t;
  import gzws_pkg::pc_t;
  import gzws_pkg::variant_e;
  import gzws_pkg::VARIANT_C;
  import gzws_pkg::UNIT_ALU;
  import gzws_pkg::FETCH_START;
  import gzws_pkg::FETCH_REDIRECT;
  import gzws_pkg::TRAP_STACK_OVERFLOW;
  import gzws_pkg::ERR_FETCH_NO_ENTRY;
  import gzws_pkg::ERR_FETCH_DEAD_WARP;
  import gzws_pkg::ERR_RECORD_IDLE_WARP;
  import gzws_pkg::ERR_LAUNCH_BAD_HEADER;
  import gzws_pkg::ERR_LAUNCH_GROUP_FULL;
  import gzws_pkg::ERR_LAUNCH_BEAT_ORDER;
  import gzws_pkg::ERR_LAUNCH_INTERLEAVED;
  import gzws_ref_model::*;
  import gzws_tb_pkg::*;
#(
    parameter int NUM_WARPS = gzws_pkg::BUILD_R.num_warps,
    parameter int WARP_WIDTH = gzws_pkg::BUILD_R.warp_width,
    parameter int NUM_LANES = gzws_pkg::BUILD_R.num_lanes,
    parameter int NUM_BANKS = gzws_pkg::BUILD_R.num_banks,
    parameter int NUM_COLLECTORS = gzws_pkg::BUILD_R.num_collectors,
    parameter int NUM_REGS = gzws_pkg::BUILD_R.num_regs,
    parameter int STACK_DEPTH = gzws_pkg::BUILD_R.stack_depth,
    parameter int GROUP_SIZE = NUM_WARPS,
    parameter variant_e VARIANT = gzws_pkg::BUILD_R.variant,
    parameter int GROUP_WAIT_LIMIT = gzws_pkg::BUILD_R.group_wait_limit,
    parameter int CREDIT_WAIT_LIMIT = gzws_pkg::BUILD_R.credit_wait_limit,
    // an instance inside a larger testbench leaves the verdict and the end to its parent
    parameter bit STANDALONE = 1'b1,
    // the parent serves the LSU port with its own unit and memory
    parameter bit EXTERNAL_LSU = 1'b0
);

  localparam config_t CONFIG = '{
      num_warps: NUM_WARPS,
      warp_width: WARP_WIDTH,
      num_lanes: NUM_LANES,
      num_banks: NUM_BANKS,
      num_collectors: NUM_COLLECTORS,
      num_regs: NUM_REGS,
      stack_depth: STACK_DEPTH,
      group_size: GROUP_SIZE,
      variant: VARIANT
  };

  typedef gzws_ref_types#(CONFIG)::warp_t warp_t;
  typedef gzws_ref_types#(CONFIG)::reg_t reg_t;
  typedef gzws_ref_types#(CONFIG)::fetch_instr_t fetch_instr_t;
  typedef gzws_ref_types#(CONFIG)::fetch_ctrl_t fetch_ctrl_t;
  typedef gzws_ref_types#(CONFIG)::launch_beat_t launch_beat_t;
  typedef gzws_ref_types#(CONFIG)::dispatch_t dispatch_t;
  typedef gzws_ref_types#(CONFIG)::writeback_t writeback_t;
  typedef gzws_ref_types#(CONFIG)::done_t done_t;


  localparam logic [CSR_ADDR_W-1:0] CSR_ID = 12'h000;
  localparam logic [CSR_ADDR_W-1:0] CSR_VERSION = 12'h004;
  localparam logic [CSR_ADDR_W-1:0] CSR_CONFIG0 = 12'h008;
  localparam logic [CSR_ADDR_W-1:0] CSR_CONFIG1 = 12'h00C;
  localparam logic [CSR_ADDR_W-1:0] CSR_WARP_LIVE = 12'h010;
  localparam logic [CSR_ADDR_W-1:0] CSR_TRAP_STATUS = 12'h020;
  localparam logic [CSR_ADDR_W-1:0] CSR_TRAP_WARP = 12'h024;
  localparam logic [CSR_ADDR_W-1:0] CSR_TRAP_PC = 12'h028;
  localparam logic [CSR_ADDR_W-1:0] CSR_ERROR = 12'h030;
  localparam logic [CSR_ADDR_W-1:0] CSR_IRQ_ENABLE = 12'h034;
  localparam logic [CSR_ADDR_W-1:0] CSR_SUBWARPS = 12'h040;
  localparam logic [CSR_ADDR_W-1:0] CSR_IDLE_CYCLES = 12'h044;
  localparam logic [CSR_ADDR_W-1:0] CSR_UNMAPPED = 12'hFFC;
  localparam logic [31:0] ID_VALUE = 32'h475A_5753;
  localparam int ALU = int'(UNIT_ALU);
  localparam int LSU = 3;
  // opcode of no kernel, for instructions presented without a credit
  localparam logic [7:0] MARKER_OPCODE = 8'hEE;
  // start pc of the credit kernels
  localparam int CREDIT_ENTRY = 'h1000;
  // byte address bits of one word per thread of a warp
  localparam int WARP_ADDRESS_BITS = $clog2(WARP_WIDTH) + 2;

  logic clk;
  // the testbench samples reset at the clock to check outputs in reset
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic fetch_instr_valid;
  fetch_instr_t fetch_instr;
  logic fetch_ctrl_valid;
  fetch_ctrl_t fetch_ctrl;
  logic fetch_credit_valid;
  warp_t fetch_credit_warp;
  logic launch_valid;
  logic launch_ready;
  launch_beat_t launch_beat;
  logic [NUM_EXEC_UNITS-1:0] dispatch_valid;
  logic [NUM_EXEC_UNITS-1:0] dispatch_ready;
  dispatch_t [NUM_EXEC_UNITS-1:0] dispatch_subwarp;
  logic [NUM_EXEC_UNITS-1:0] writeback_valid;
  logic [NUM_EXEC_UNITS-1:0] writeback_ready;
  writeback_t [NUM_EXEC_UNITS-1:0] writeback_record;
  logic done_valid;
  done_t done;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [CSR_ADDR_W-1:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  gzws_top #(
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
      .CREDIT_WAIT_LIMIT(CREDIT_WAIT_LIMIT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fetch_instr_valid(fetch_instr_valid),
      .fetch_instr(fetch_instr),
      .fetch_ctrl_valid(fetch_ctrl_valid),
      .fetch_ctrl(fetch_ctrl),
      .fetch_credit_valid(fetch_credit_valid),
      .fetch_credit_warp(fetch_credit_warp),
      .launch_valid(launch_valid),
      .launch_ready(launch_ready),
      .launch_beat(launch_beat),
      .dispatch_valid(dispatch_valid),
      .dispatch_ready(dispatch_ready),
      .dispatch_subwarp(dispatch_subwarp),
      .writeback_valid(writeback_valid),
      .writeback_ready(writeback_ready),
      .writeback_record(writeback_record),
      .done_valid(done_valid),
      .done(done),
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

  gzws_tb_log log = new(STANDALONE ? "" : $sformatf("%m: "));
  gzws_tb_random random;
  gzws_tb_fetch #(CONFIG) fetch;
  gzws_tb_unit #(CONFIG) unit_models[NUM_EXEC_UNITS];
  gzws_tb_launch #(CONFIG) launcher;
  gzws_tb_checker #(CONFIG) scoreboard;
  gzws_tb_kernel #(CONFIG) kernel;
  int seed;
  int watchdog_limit;
  bit models_on;
  string test_name;
  bit test_reported;

  logic [NUM_EXEC_UNITS-1:0] dispatch_waiting;
  dispatch_t [NUM_EXEC_UNITS-1:0] dispatch_held;
  int ready_low_cycles;

  // knobs and counts of the port-level bounds and the repeated records
  int warp_wait_limit;
  int beat_wait_limit;
  int beat_wait;
  int beat_wait_longest;
  bit duplicate_last;
  int duplicates;
  int duplicate_writes;
  bit duplicated[int];
  int duplicate_slot[NUM_EXEC_UNITS];
  int marker_dispatches;

  // With an external LSU the parent loads its memory from the LSU model's array at each
  // memory_loaded, and copies the final image back into it while memory_wanted is set.
  event memory_loaded;
  bit memory_wanted;

  // reset falls after time zero, so the asynchronous reset sees an edge from random state
  initial begin
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // inputs change two time unit_models after the edge and are sampled at the falling edge, so
  // this block is a delayed driver, not a flop
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    log.next_cycle();
    #2;
    if (rst_n && models_on) begin
      fetch.drive(log.cycle);
      fetch_instr_valid = fetch.valid;
      fetch_instr = fetch.payload;
      for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
        if (EXTERNAL_LSU && unit == LSU) continue;
        unit_models[unit].drive(log.cycle);
        dispatch_ready[unit] = unit_models[unit].dispatch_ready;
        writeback_valid[unit] = unit_models[unit].presenting;
        writeback_record[unit] = unit_models[unit].presenting ? unit_models[unit].current.record : '0;
      end
      launcher.drive(log.cycle);
      launch_valid = launcher.valid;
      launch_beat  = launcher.valid ? launcher.current.beat : '0;

      // The credit is read one time unit after the other inputs change, so that a credit
      // that depends on them in the same cycle has settled.
      if (fetch.same_cycle) begin
        #1;
        fetch.drive_credit(fetch_credit_valid, fetch_credit_warp);
        fetch_instr_valid = fetch.valid;
        fetch_instr = fetch.payload;
      end
    end else if (!rst_n) begin
      fetch_instr_valid = 1'b0;
      dispatch_ready = '0;
      writeback_valid = '0;
    end
  end

  /* verilator lint_on BLKSEQ */

  always @(negedge clk) begin
    if (!rst_n) begin
      if (launch_ready || dispatch_valid != '0 || writeback_ready != '0 || fetch_ctrl_valid ||
          fetch_credit_valid || done_valid || apb_pready)
        log.error("a ready or valid output is high in reset");
    end else if (models_on) begin
      observe();
    end
  end

  function automatic int outstanding_of(int slot);
    int total;
    total = 0;
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++)
    total += unit_models[unit].outstanding_warp[slot];
    return total;
  endfunction

  function automatic void observe();
    longint cycle;
    cycle = log.cycle;

    // handshake stability
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      if (dispatch_waiting[unit] && (!dispatch_valid[unit] || dispatch_subwarp[unit] != dispatch_held[unit]))
        log.error($sformatf("unit %0d: dispatch withdrawn or changed before ready", unit));
      dispatch_waiting[unit] = dispatch_valid[unit] && !dispatch_ready[unit];
      dispatch_held[unit] = dispatch_subwarp[unit];
    end

    // dispatch and writeback
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      if (dispatch_valid[unit] && dispatch_ready[unit]) begin
        scoreboard.on_dispatch(cycle, unit, dispatch_subwarp[unit]);
        if (dispatch_subwarp[unit].opcode == MARKER_OPCODE) marker_dispatches++;
      end
      unit_models[unit].observe(cycle, dispatch_valid[unit], dispatch_subwarp[unit],
                                writeback_ready[unit]);
    end

    // one repeat of the last record of each warp, presented right after the original is taken
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      int slot;
      int launch_index;
      if (!unit_models[unit].taken_now) continue;
      slot = int'(unit_models[unit].taken_last.record.tag.warp);
      if (unit_models[unit].taken_last.injected) begin
        if (duplicate_slot[unit] == slot) duplicate_slot[unit] = -1;
        continue;
      end
      launch_index = scoreboard.slot_launch[slot];
      if (!duplicate_last || launch_index < 0 || duplicated.exists(
              launch_index
          ) || !scoreboard.all_dispatched(
              slot
          ) || outstanding_of(
              slot
          ) != 0)
        continue;
      duplicated[launch_index] = 1'b1;
      duplicate_slot[unit] = slot;
      unit_models[unit].inject_record(unit_models[unit].taken_last.record);
      log.note($sformatf(
               "unit %0d repeats the last record of launch %0d (warp %0d)", unit, launch_index, slot
               ));
      duplicates++;
      if (unit_models[unit].taken_last.record.write) duplicate_writes++;
    end
    launcher.hold_headers = 1'b0;
    foreach (duplicate_slot[unit]) if (duplicate_slot[unit] >= 0) launcher.hold_headers = 1'b1;

    // launch
    if (launch_valid && !launch_ready) ready_low_cycles++;
    if (launch_valid && !launch_ready && !launch_beat.header) begin
      beat_wait++;
      if (beat_wait > beat_wait_longest) beat_wait_longest = beat_wait;
      if (beat_wait_limit > 0 && beat_wait == beat_wait_limit + 1)
        log.error($sformatf("a register beat has waited %0d cycles for launch_ready", beat_wait));
    end else begin
      beat_wait = 0;
    end
    launcher.observe(launch_ready);

    // completion
    if (done_valid) begin
      scoreboard.on_done(done, outstanding_of(int'(done.warp)));
      launcher.release_workgroup(done.workgroup);
    end

    // commands and credits, after completion so that a slot can be reused in one cycle
    if (fetch_ctrl_valid && fetch_ctrl.cmd == FETCH_START)
      foreach (duplicate_slot[unit])
      if (duplicate_slot[unit] == int'(fetch_ctrl.warp))
        log.error($sformatf(
                  "warp %0d restarted before its repeated record was taken", fetch_ctrl.warp));
    if (fetch_ctrl_valid) scoreboard.on_command(fetch_ctrl);
    scoreboard.check_waits(cycle, warp_wait_limit);
    fetch.observe(cycle, fetch_ctrl_valid, fetch_ctrl, fetch_credit_valid, fetch_credit_warp);
  endfunction

  // apb
  task automatic apb_transfer(input logic write, input logic [CSR_ADDR_W-1:0] address,
                              input logic [31:0] write_data, output logic [31:0] read_data,
                              output logic error, input bit now = 1'b0);
    int wait_cycles;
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
        log.error($sformatf("APB access to %h never completes", address));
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

  task automatic csr_read(input logic [CSR_ADDR_W-1:0] address, output logic [31:0] data);
    logic error;
    apb_transfer(1'b0, address, '0, data, error);
    if (error) log.error($sformatf("pslverr on read of %h", address));
  endtask

  task automatic csr_write(input logic [CSR_ADDR_W-1:0] address, input logic [31:0] data);
    logic [31:0] unused;
    logic error;
    apb_transfer(1'b1, address, data, unused, error);
    if (error) log.error($sformatf("pslverr on write of %h", address));
  endtask

  task automatic csr_expect(input logic [CSR_ADDR_W-1:0] address, input logic [31:0] expected,
                            input string name);
    logic [31:0] data;
    csr_read(address, data);
    if (data !== expected) log.error($sformatf("%s reads %h, expected %h", name, data, expected));
  endtask

  // reset of the block and every model
  task automatic apply_reset(int cycles);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    models_on = 1'b0;
    fetch_instr_valid = 1'b0;
    fetch_instr = '0;
    launch_valid = 1'b0;
    launch_beat = '0;
    dispatch_ready = '0;
    writeback_valid = '0;
    writeback_record = '0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    fetch.reset();
    foreach (unit_models[unit]) unit_models[unit].reset();
    launcher.reset();
    dispatch_waiting = '0;
    foreach (duplicate_slot[unit]) duplicate_slot[unit] = -1;
    beat_wait = 0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    models_on = 1'b1;
  endtask

  function automatic void configure_models();
    fetch.latency_min = kernel.knobs.get_int("fetch_latency_min", 1);
    fetch.latency_max = kernel.knobs.get_int("fetch_latency_max", 4);
    fetch.same_cycle  = kernel.knobs.get_int("fetch_same_cycle", 0) != 0;
    foreach (unit_models[unit]) begin
      string prefix;
      prefix = unit == 0 ? "alu" : unit == 1 ? "mul" : unit == 2 ? "sfu" : "lsu";
      unit_models[unit].latency_min = kernel.knobs.get_int({prefix, "_latency_min"}, 1);
      unit_models[unit].latency_max = kernel.knobs.get_int({prefix, "_latency_max"}, 6);
      unit_models[unit].dispatch_stall = kernel.knobs.get_int("dispatch_stall", 20);
      unit_models[unit].writeback_stall = kernel.knobs.get_int("writeback_stall", 20);
      unit_models[unit].interval = unit == 2 ? kernel.knobs.get_int("sfu_interval", 1) : 1;
    end
    watchdog_limit  = kernel.max_cycles;
    warp_wait_limit = kernel.knobs.get_int("warp_wait_limit", 0);
    beat_wait_limit = kernel.knobs.get_int("launch_beat_wait_limit", 0);
    duplicate_last  = kernel.knobs.get_int("duplicate_last_record", 0) != 0;
  endfunction

  // a kernel written to fill the stack must do so in the model
  function automatic void check_stack_depth();
    int deepest;
    deepest = 0;
    foreach (kernel.model.warps[index])
    if (kernel.model.warps[index].deepest > deepest) deepest = kernel.model.warps[index].deepest;
    log.note($sformatf("deepest stack in the model %0d entries", deepest));
    if (deepest < kernel.knobs.get_int("min_stack_depth", 0))
      log.error($sformatf(
                "the model's deepest stack holds %0d entries, %0d expected",
                deepest,
                kernel.knobs.get_int(
                    "min_stack_depth", 0
                )
                ));
  endfunction

  function automatic void load_memory();
    unit_models[LSU].memory.delete();
    foreach (kernel.initial_memory[address])
    unit_models[LSU].memory[address] = kernel.initial_memory[address];
    ->memory_loaded;
  endfunction

  // new kernel object from a file or from inline lines, model run included
  function automatic bit prepare_kernel(string path, string lines[$]);
    kernel = new(seed, log);
    void'($value$plusargs("root=%s", kernel.root));
    kernel.name = path;
    if (lines.size() > 0) void'(kernel.load_lines(lines));
    else void'(kernel.load_file({kernel.root, "/", path}));
    if (kernel.failed) return 1'b0;
    kernel.model.run();
    foreach (kernel.model.errors[index]) log.error(kernel.model.errors[index]);
    if (kernel.model.errors.size() > 0) return 1'b0;
    if (kernel.knobs.exists("min_stack_depth")) check_stack_depth();
    scoreboard = new(kernel.model, log);
    fetch.code = kernel.model.code;
    configure_models();
    return 1'b1;
  endfunction

  function automatic int start_kernel();
    int intruders;
    scoreboard.reset();
    load_memory();
    intruders = launcher.enqueue(
        kernel.model, kernel.knobs.get_string("launch_order", "sequential") == "interleave");
    return intruders;
  endfunction

  // waits for every launch to complete, or for the watchdog
  task automatic wait_kernel(longint limit_cycle = -1);
    longint start;
    start = log.cycle;
    while (!scoreboard.finished()) begin
      @(negedge clk);
      if (limit_cycle >= 0 && log.cycle >= limit_cycle) return;
      if (log.cycle - start > longint'(watchdog_limit)) begin
        log.error($sformatf(
                  "watchdog: %0d of %0d launches started, %0d done, %0d sub-warps dispatched after %0d cycles",
                  scoreboard.next_start,
                  kernel.model.warps.size(),
                  scoreboard.done_count,
                  scoreboard.dispatched,
                  watchdog_limit
                  ));
        return;
      end
      if (log.error_count > 20) return;
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic check_memory();
    int compared;
    compared = 0;
    if (EXTERNAL_LSU) begin
      memory_wanted = 1'b1;
      wait (!memory_wanted);
    end
    foreach (kernel.model.memory[address]) begin
      data_t seen;
      seen = unit_models[LSU].memory.exists(address) ? unit_models[LSU].memory[address] : '0;
      if (seen != kernel.model.memory[address]) begin
        log.error(
            $sformatf(
            "memory %h holds %h, expected %h", address << 2, seen, kernel.model.memory[address]));
      end
      compared++;
    end
    foreach (unit_models[LSU].memory_written[address]) begin
      if (!kernel.model.memory.exists(address))
        log.error($sformatf("memory %h written, the model writes nothing there", address << 2));
    end
    foreach (kernel.check_regions[index]) begin
      for (int word = 0; word < kernel.check_regions[index].count; word++) begin
        int unsigned address;
        data_t expected;
        data_t seen;
        address = (kernel.check_regions[index].address >> 2) + word;
        expected = kernel.model.memory.exists(address) ? kernel.model.memory[address] : '0;
        seen = unit_models[LSU].memory.exists(address) ? unit_models[LSU].memory[address] : '0;
        if (seen != expected)
          log.error($sformatf(
                    "checked region: memory %h holds %h, expected %h", address << 2, seen, expected
                    ));
      end
    end
    foreach (kernel.digests[index]) begin
      foreach (kernel.digests[index].words[word]) begin
        int unsigned address;
        data_t seen;
        address = (kernel.digests[index].address >> 2) + word;
        seen = unit_models[LSU].memory.exists(address) ? unit_models[LSU].memory[address] : '0;
        if (seen != kernel.digests[index].words[word])
          log.error($sformatf(
                    "%s word %0d: memory %h holds %h, expected %h",
                    kernel.digests[index].path,
                    word,
                    address << 2,
                    seen,
                    kernel.digests[index].words[word]
                    ));
        if (kernel.model.memory.exists(
                address
            ) && kernel.model.memory[address] != kernel.digests[index].words[word])
          log.error($sformatf(
                    "%s word %0d: the model gives %h",
                    kernel.digests[index].path,
                    word,
                    kernel.model.memory[address]
                    ));
      end
    end
    log.note($sformatf("%0d memory words compared", compared));
  endtask

  // trap record, error bits and irq against the model
  task automatic check_status(logic [31:0] expected_errors);
    logic [31:0] status;
    logic [31:0] trap_warp;
    logic [31:0] trap_pc;
    logic [31:0] errors;
    logic [31:0] enable;
    int traps[$];
    bit matched;
    foreach (kernel.model.warps[index])
      if (kernel.model.warps[index].state == WARP_TRAPPED) traps.push_back(index);
    csr_read(CSR_TRAP_STATUS, status);
    csr_read(CSR_TRAP_WARP, trap_warp);
    csr_read(CSR_TRAP_PC, trap_pc);
    csr_read(CSR_ERROR, errors);
    csr_read(CSR_IRQ_ENABLE, enable);
    if (errors != expected_errors)
      log.error($sformatf("ERROR reads %h, expected %h", errors, expected_errors));
    if (status[0] != (traps.size() > 0) || status[1] != (traps.size() > 1))
      log.error($sformatf("TRAP_STATUS reads %h with %0d traps expected", status, traps.size()));
    matched = traps.size() == 0;
    foreach (traps[index]) begin
      gzws_ref_warp #(CONFIG) warp;
      warp = kernel.model.warps[traps[index]];
      if (status[5:4] == warp.trap_cause && trap_pc == warp.trap_pc &&
          int'(trap_warp) == scoreboard.launch_slot[traps[index]])
        matched = 1'b1;
    end
    if (!matched)
      log.error($sformatf(
                "trap record cause %0d warp %0d pc %0d matches no trapped warp",
                status[5:4],
                trap_warp,
                trap_pc
                ));
    @(negedge clk);
    if (irq !== ((status[0] && enable[0]) || (errors != 0 && enable[1])))
      log.error($sformatf(
                "irq %b with TRAP_STATUS %h ERROR %h IRQ_ENABLE %h", irq, status, errors, enable));
  endtask

  task automatic report_figures();
    logic [31:0] subwarps;
    longint span;
    real rate;
    real target;
    csr_read(CSR_SUBWARPS, subwarps);
    if (int'(subwarps) != kernel.model.total_subwarps)
      log.end_error(
          $sformatf(
          "SUBWARPS reads %0d, the model issues %0d", subwarps, kernel.model.total_subwarps));
    if (scoreboard.dispatched != kernel.model.total_subwarps)
      log.end_error($sformatf(
                    "%0d sub-warps dispatched, the model issues %0d",
                    scoreboard.dispatched,
                    kernel.model.total_subwarps
                    ));
    span = scoreboard.last_dispatch - scoreboard.first_dispatch + 1;
    rate = span > 0 ? real'(subwarps) / real'(span) : 0.0;
    log.note($sformatf(
             "%0d sub-warps in %0d cycles from the first dispatch to the last, %0.4f a cycle",
             subwarps,
             span,
             rate
             ));
    // a target is checked, and check_issue_rate is the older name of target_issue_rate
    if (kernel.knobs.exists("target_issue_rate") || kernel.knobs.exists("check_issue_rate")) begin
      target = kernel.knobs.get_real("target_issue_rate",
                                     kernel.knobs.get_real("check_issue_rate", 0.0));
      $display("FIGURE issue_rate=%0.3f target=%0.3f %0s", rate, target,
               rate >= target ? "MET" : "MISSED");
      if (rate < target)
        gzws_run_end_pkg::miss("issue_rate", $sformatf(
                               "%sissue rate %0.4f is below %0.3f", log.prefix, rate, target));
    end
    if (kernel.knobs.exists("target_slot_use")) begin
      target = kernel.knobs.get_real("target_slot_use", 0.0);
      $display("FIGURE slot_use=%0.3f target=%0.3f %0s", rate, target,
               rate >= target ? "MET" : "MISSED");
      if (rate < target)
        gzws_run_end_pkg::miss("slot_use", $sformatf(
                               "%sissue-slot use %0.4f is below %0.3f", log.prefix, rate, target));
    end
  endtask

  // complete kernel run, with an optional reset under traffic
  task automatic run_kernel(string path, string lines[$], bit check_registers = 1'b1);
    int intruders;
    int reset_at;
    logic [31:0] id;
    logic apb_error;
    if (!prepare_kernel(path, lines)) return;
    reset_at  = kernel.knobs.get_int("reset_at", -1);
    intruders = start_kernel();
    if (reset_at >= 0) begin
      wait_kernel(log.cycle + longint'(reset_at));
      log.note($sformatf(
               "reset under traffic, %0d of %0d launches done",
               scoreboard.done_count,
               kernel.model.warps.size()
               ));
      apply_reset(3);
      intruders = start_kernel();

      // first launch beat and an APB read in the first cycle after the reset
      launcher.no_gap = 1'b1;
      fork
        apb_transfer(1'b0, CSR_ID, '0, id, apb_error, 1'b1);
        begin
          @(negedge clk);
          if (!launch_valid) log.error("no launch beat in the first cycle after reset");
          if (launch_ready) log.error("launch beat taken in the first cycle after reset");
          @(negedge clk);
          if (!launch_ready) log.error("launch beat not taken in the second cycle after reset");
        end
      join
      if (apb_error || id != ID_VALUE)
        log.error($sformatf("APB read in the first cycle after reset: %h, pslverr %b", id, apb_error
                  ));
    end
    wait_kernel();
    report_bounds();
    if (!scoreboard.finished()) return;
    check_memory();
    if (!check_registers) return;
    check_status(
        (intruders > 0 ? 32'h1 << ERR_LAUNCH_INTERLEAVED : 32'h0) |
                 (duplicates > 0 ? 32'h1 << ERR_RECORD_IDLE_WARP : 32'h0));
    report_figures();
  endtask

  function automatic void report_bounds();
    int after_stop_minimum;
    log.note($sformatf(
             "longest wait for a dispatch %0d cycles, longest register-beat wait %0d cycles",
             scoreboard.longest_wait,
             beat_wait_longest
             ));
    log.note($sformatf(
             "%0d sub-warps dispatched after their warp's STOP", scoreboard.dispatched_after_stop));
    after_stop_minimum = kernel.knobs.get_int("min_dispatch_after_stop", 0);
    if (scoreboard.dispatched_after_stop < after_stop_minimum)
      log.end_error($sformatf(
                    "%0d sub-warps dispatched after their warp's STOP, at least %0d expected",
                    scoreboard.dispatched_after_stop,
                    after_stop_minimum
                    ));
    if (fetch.same_cycle) begin
      log.note(
          $sformatf(
          "%0d instructions presented in the cycle of their credit", fetch.same_cycle_pcs.size()));
      if (fetch.same_cycle_pcs.size() == 0)
        log.end_error("no instruction was presented in the cycle of its credit");
    end
    if (duplicate_last) begin
      log.note($sformatf(
               "%0d last records repeated, %0d of them with a register write",
               duplicates,
               duplicate_writes
               ));
      if (duplicate_writes == 0) log.end_error("no last record with a register write was repeated");
    end
  endfunction

  // Each branch diverges with both paths pushed, so the stack grows by two entries a
  // branch and overflows at every STACK_DEPTH. Thread k leaves at branch k.
  function automatic void overflow_lines(ref string lines[$]);
    int branches;
    branches = STACK_DEPTH / 2 + 1 > 10 ? STACK_DEPTH / 2 + 1 : 10;
    lines = '{".threads 32", ".init r1 tid"};
    for (int level = 0; level < branches; level++)
    lines.push_back($sformatf("  beqi r1, %0d, away, j%0d", level, level));
    for (int level = branches - 1; level > 0; level--)
    lines.push_back($sformatf("j%0d: nop", level));
    lines.push_back("j0: exit");
    lines.push_back("away: exit");
  endfunction

  // one thread leaves at each level, so the stack holds levels + 1 entries, then unwinds
  function automatic void nest_lines(int levels, ref string lines[$]);
    lines = '{
        ".warps 2",
        ".init r0 gtid",
        ".init r3 tid",
        ".knob alu_latency_max 10",
        $sformatf(".knob min_stack_depth %0d", levels + 1),
        "  shli r11, r0, 4",
        "  addi r11, r11, 0x100000",
        "  movi r10, 0"
    };
    for (int level = 0; level < levels; level++) begin
      lines.push_back($sformatf("  beqi r3, %0d, end%0d, end%0d", level, level, level));
      lines.push_back($sformatf("  addi r10, r10, %0d", level + 1));
    end
    lines.push_back("  sw r10, r11, 0");
    for (int level = levels - 1; level >= 0; level--)
    lines.push_back($sformatf("end%0d: xori r10, r10, %0d", level, 256 << (level % 8)));
    lines.push_back("  sw r10, r11, 4");
    lines.push_back("  exit");
  endfunction

  // Two workgroups whose upper halves exit before the first barrier, and a second barrier
  // after the odd threads of warp 1 of each group have exited. Each staying warp reads the
  // slow stores of its partner (warp ^ 1) after each barrier.
  function automatic void barrier_lines(ref string lines[$]);
    int group;
    int partner;
    group = NUM_WARPS >= 8 ? 8 : 4;
    partner = 1 << WARP_ADDRESS_BITS;
    lines = '{
        $sformatf(".warps %0d", 2 * group),
        $sformatf(".wgsize %0d", group),
        ".init r0 gtid",
        ".init r1 warp",
        ".init r2 rand",
        ".init r3 tid",
        ".knob lsu_latency_min 40",
        ".knob lsu_latency_max 200",
        "  shli r6, r0, 4",
        "  addi r6, r6, 0x100000",
        $sformatf("  shli r7, r1, %0d", WARP_ADDRESS_BITS),
        "  shli r8, r3, 2",
        "  add r7, r7, r8",
        "  addi r7, r7, 0x300000",
        $sformatf("  andi r4, r1, %0d", group - 1),
        $sformatf("  blti r4, %0d, stay, stay", group / 2),
        "  sw r2, r6, 0",
        "  exit",
        "stay: mullo r10, r2, r1",
        "  sw r10, r7, 0",
        "  bar",
        $sformatf("  xori r11, r7, %0d", partner),
        "  lw r12, r11, 0",
        "  sw r12, r6, 4",
        "  bnei r4, 1, keep, keep",
        "  andi r5, r3, 1",
        "  beqi r5, 0, keep, keep",
        "  exit",
        "keep: add r13, r12, r3",
        "  sw r13, r7, 0x20000",
        "  bar",
        $sformatf("  xori r14, r7, %0d", partner),
        "  lw r15, r14, 0x20000",
        "  sw r15, r6, 8",
        "  exit"
    };
  endfunction

  // small kernels of the directed tests
  function automatic void kernel_lines(string name, ref string lines[$]);
    lines.delete();
    case (name)
      "basic": begin
        lines = '{
            ".warps 3",
            $sformatf(".threads_list %0d 20 1", WARP_WIDTH),
            ".init r1 tid",
            ".init r2 warp",
            "  movi r3, 0x100",
            "  add r4, r1, r2",
            "  mullo r5, r4, r4",
            "  popc r6, r5",
            "  shli r7, r1, 2",
            "  add r7, r7, r3",
            $sformatf("  shli r8, r2, %0d", WARP_ADDRESS_BITS),
            "  add r7, r7, r8",
            "  sw r6, r7, 0",
            "  lw r9, r7, 0",
            "  add r10, r9, r5",
            "  sw r10, r7, 0x1000",
            "  exit"
        };
      end
      "branchy": begin
        lines = '{
            ".warps 4",
            ".wgsize 2",
            ".init r1 tid",
            ".init r2 gtid",
            "  movi r3, 0",
            "loop: andi r4, r1, 3",
            "  bnei r4, 0, skip, join",
            "  addi r3, r3, 5",
            "skip: nop",
            "join: addi r1, r1, 1",
            "  slti r5, r3, 20",
            "  bnei r5, 0, loop, done",
            "done: shli r6, r2, 2",
            "  sw r3, r6, 0x2000",
            "  bar",
            $sformatf("  xori r9, r2, %0d", WARP_WIDTH),
            "  shli r9, r9, 2",
            "  lw r7, r9, 0x2000",
            "  add r8, r7, r7",
            "  sw r8, r6, 0x3000",
            "  exit"
        };
      end
      "stall_lsu": begin
        lines = '{
            ".threads 16",
            ".init r1 tid",
            "  lw r2, r1, 0",
            "  add r3, r2, r2",
            "  add r4, r2, r2",
            "  add r5, r3, r4",
            "  add r6, r5, r1",
            "  shli r7, r1, 2",
            "  sw r6, r7, 0x400",
            "  exit"
        };
      end
      "held_branch": begin
        lines = '{
            ".threads 16",
            ".init r1 tid",
            "  addi r2, r1, 1",
            "  beqi r1, 1000, next, next",
            "next: addi r3, r2, 2",
            "  shli r4, r1, 2",
            "  sw r3, r4, 0x400",
            "  exit"
        };
      end
      "illegal": begin
        lines = '{".threads 8", ".init r1 tid", "  addi r2, r1, 1", "  raw unit=4 op=9", "  exit"};
      end
      "overflow": overflow_lines(lines);
      "nest_full": nest_lines(STACK_DEPTH - 1, lines);
      "barrier_exited": barrier_lines(lines);
      default: ;
    endcase
  endfunction

  task automatic run_named(string name, bit check_registers = 1'b1);
    string lines[$];
    kernel_lines(name, lines);
    run_kernel(name, lines, check_registers);
  endtask

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic expect_error_bit(int error_bit, string name);
    logic [31:0] errors;
    wait_cycles(4);
    csr_read(CSR_ERROR, errors);
    if (errors != (32'h1 << error_bit))
      log.error($sformatf("%s: ERROR reads %h, expected %h", name, errors, 32'h1 << error_bit));
    @(negedge clk);
    if (irq !== 1'b1) log.error($sformatf("%s: irq low with an error pending", name));
    csr_write(CSR_ERROR, 32'h1 << error_bit);
    csr_expect(CSR_ERROR, 32'h0, {name, ": ERROR after clearing"});
    @(negedge clk);
    if (irq !== 1'b0) log.error($sformatf("%s: irq high after clearing", name));
  endtask

  task automatic wait_started(int launch_count);
    int guard;
    guard = 0;
    while (scoreboard.next_start < launch_count && guard < 2000) begin
      @(negedge clk);
      guard++;
    end
    if (scoreboard.next_start < launch_count) log.error("launch never started");
  endtask

  task automatic expect_no_start(int cycles, string name);
    int started;
    started = scoreboard.next_start;
    wait_cycles(cycles);
    if (scoreboard.next_start != started) log.error($sformatf("%s: dropped launch started", name));
  endtask

  // protocol errors
  task automatic test_err_dead_warp();
    fetch_instr_t instr;
    string lines[$];
    instr = '0;
    instr.warp = warp_t'(NUM_WARPS - 1);
    instr.instr.unit = UNIT_ALU;
    instr.instr.dst_valid = 1'b1;
    instr.instr.dst_reg = reg_t'(1);
    fetch.inject(instr);
    expect_no_start(8, "dead warp");
    if (scoreboard.dispatched != 0) log.error("instruction for a dead warp was dispatched");
    expect_error_bit(ERR_FETCH_DEAD_WARP, "dead warp");
    run_named("basic");
  endtask

  task automatic test_err_no_entry();
    string lines[$];
    fetch_instr_t instr;
    int slot;
    int guard;
    kernel_lines("stall_lsu", lines);
    if (!prepare_kernel("stall_lsu", lines)) return;
    unit_models[LSU].hold = 1'b1;
    void'(start_kernel());
    wait_started(1);
    slot  = scoreboard.launch_slot[0];
    guard = 0;
    while (!(fetch.pc[slot] == 3 && fetch.credits[slot] == 0) && guard < 500) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 500) begin
      log.error("the instruction buffer never fills");
      return;
    end
    wait_cycles(6);
    instr.warp  = warp_t'(slot);
    instr.instr = fetch.lookup(3);
    fetch.inject(instr);
    wait_cycles(2);
    expect_error_bit(ERR_FETCH_NO_ENTRY, "no entry");
    unit_models[LSU].hold = 1'b0;
    wait_kernel();
    if (!scoreboard.finished()) return;
    check_memory();
    check_status(32'h0);
  endtask

  // The ALU is held, so the branch stays unresolved after its issue and the credits of the
  // entries popped around it are held. The buffer then has a free entry but fetch has no
  // credit, and an instruction sent anyway must be dropped.
  task automatic test_err_no_entry_held();
    string lines[$];
    fetch_instr_t instr;
    int slot;
    int guard;
    kernel_lines("held_branch", lines);
    if (!prepare_kernel("held_branch", lines)) return;
    unit_models[0].hold = 1'b1;
    void'(start_kernel());
    wait_started(1);
    slot  = scoreboard.launch_slot[0];
    guard = 0;
    while (!(fetch.pc[slot] >= 2 && fetch.credits[slot] == 0) && guard < 500) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 500) begin
      log.error("fetch never runs out of credits behind the branch");
      return;
    end
    wait_cycles(20);
    if (fetch.credits[slot] != 0) log.error("a credit came back while the branch was unresolved");
    instr.warp  = warp_t'(slot);
    instr.instr = fetch.lookup(fetch.pc[slot]);
    fetch.inject(instr);
    wait_cycles(2);
    expect_error_bit(ERR_FETCH_NO_ENTRY, "no credit behind a branch");
    unit_models[0].hold = 1'b0;
    wait_kernel();
    if (!scoreboard.finished()) return;
    check_memory();
    check_status(32'h0);
  endtask

  // one warp, the load's consumer and the next instruction (a never-taken branch with
  // with_branch, a jump over one instruction with with_jump) waiting in the buffer
  function automatic void credit_lines(bit with_branch, int lsu_latency, ref string lines[$],
                                       input bit with_jump = 1'b0);
    string words;
    words = "";
    for (int thread = 0; thread < WARP_WIDTH; thread++)
    words = {words, $sformatf(" %0d", 3 * thread + 5)};
    lines = '{
        ".entry start",
        ".max_cycles 5000",
        {".mem 0x100", words},
        $sformatf(".knob lsu_latency_min %0d", lsu_latency),
        $sformatf(".knob lsu_latency_max %0d", lsu_latency),
        ".knob dispatch_stall 0",
        ".knob writeback_stall 0"
    };
    repeat (CREDIT_ENTRY) lines.push_back("  nop");
    lines.push_back("start: tid r0");
    lines.push_back("  shli r5, r0, 2");
    lines.push_back("  lw r8, r5, 0x100");
    lines.push_back("  addi r9, r8, 1");
    if (with_branch) lines.push_back("  beqi r0, 1000, next, next");
    if (with_jump) begin
      lines.push_back("  jmp next");
      lines.push_back("  addi r9, r9, 7");
    end
    lines.push_back("next: addi r10, r0, 2");
    lines.push_back("  add r11, r9, r10");
    lines.push_back("  sw r11, r5, 0x4000");
    lines.push_back("  exit");
  endfunction

  function automatic bit credit_for(int slot);
    return fetch_credit_valid && int'(fetch_credit_warp) == slot;
  endfunction

  // marker copy of a running warp's next instruction, which must have no credit
  task automatic present_without_credit(int slot, pc_t next_pc, string name,
                                        output longint presented);
    if (int'(fetch.pc[slot]) != int'(next_pc) || fetch.credits[slot] != 0 || credit_for(slot))
      log.error($sformatf(
                "%s: the fetch model is at pc %0h with %0d credits, expected pc %0h and none",
                name,
                fetch.pc[slot],
                fetch.credits[slot],
                next_pc
                ));
    present_marker(slot, next_pc, name, presented);
  endtask

  // copy of the instruction at next_pc with the marker opcode, presented in the next cycle
  task automatic present_marker(int slot, pc_t next_pc, string name, output longint presented);
    fetch_instr_t instr;
    instr.warp = warp_t'(slot);
    instr.instr = fetch.lookup(next_pc);
    instr.instr.opcode = MARKER_OPCODE;
    fetch.inject(instr);
    @(negedge clk);
    presented = log.cycle;
    if (!fetch_instr_valid || !fetch.valid_injected)
      log.error($sformatf("%s: the extra instruction is not on the fetch port", name));
    if (credit_for(slot))
      log.error($sformatf("%s: a credit for warp %0d came with the extra instruction", name, slot));
  endtask

  task automatic expect_no_marker(string name);
    if (marker_dispatches != 0)
      log.error(
          $sformatf(
          "%s: %0d sub-warps with opcode %h dispatched", name, marker_dispatches, MARKER_OPCODE));
  endtask

  // credit held behind a branch
  task automatic test_err_held_credit();
    string lines[$];
    int slot;
    int guard;
    longint presented;
    credit_lines(1'b1, 300, lines);
    if (!prepare_kernel("held_credit", lines)) return;
    marker_dispatches = 0;
    void'(start_kernel());
    wait_started(1);
    slot  = scoreboard.launch_slot[0];

    // load's consumer issued
    guard = 0;
    while (!(dispatch_valid[ALU] && dispatch_ready[ALU] &&
             int'(dispatch_subwarp[ALU].pc) == CREDIT_ENTRY + 3) && guard < 1000) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 1000) begin
      log.error("the load's consumer is never dispatched");
      return;
    end
    present_without_credit(slot, pc_t'(CREDIT_ENTRY + 5), "held credit", presented);
    log.note($sformatf("extra instruction in cycle %0d", presented));
    expect_error_bit(ERR_FETCH_NO_ENTRY, "held credit");
    wait_kernel();
    if (!scoreboard.finished()) return;
    check_memory();
    check_status(32'h0);
    report_figures();
    expect_no_marker("held credit");
  endtask

  // credit of the load consumer's issue
  task automatic wait_pop_credit(int slot, output longint cycle);
    int guard;
    guard = 0;
    while (guard < 1000) begin
      if (int'(fetch.pc[slot]) == CREDIT_ENTRY + 5 && credit_for(slot)) break;
      @(negedge clk);
      guard++;
    end
    if (guard >= 1000) log.error("the credit of the load consumer's issue never comes");
    cycle = log.cycle;
  endtask

  // The cycle of the pop is not seen at the ports, so a first run finds the cycle of its
  // credit, and each later run presents an instruction a given number of cycles before it.
  // Every run starts from reset with the same random state.
  task automatic test_err_pop_credit();
    int leads[$] = '{0, 6, 5, 4, 3, 2, 1};
    string unit_names[3] = '{"alu", "mul", "sfu"};
    string lines[$];
    longint unsigned random_state;
    longint start;
    longint credit;
    longint credit_offset;
    longint presented;
    int slot;
    credit_lines(1'b0, 60, lines);
    foreach (unit_names[unit]) begin
      lines.push_back({".knob ", unit_names[unit], "_latency_min 2"});
      lines.push_back({".knob ", unit_names[unit], "_latency_max 2"});
    end
    lines.push_back(".knob fetch_latency_max 1");
    if (!prepare_kernel("pop_credit", lines)) return;
    foreach (leads[run]) begin
      int lead;
      string name;
      lead = leads[run];
      name = $sformatf("%0d cycles before the credit", lead);
      apply_reset(3);
      if (lead == 0) random_state = random.state;
      else random.state = random_state;
      marker_dispatches = 0;
      void'(start_kernel());
      start = log.cycle;
      wait_started(1);
      slot = scoreboard.launch_slot[0];

      if (lead > 0) begin
        longint target;
        target = start + credit_offset - longint'(lead);
        while (log.cycle < target - 1) @(negedge clk);
        present_without_credit(slot, pc_t'(CREDIT_ENTRY + 5), name, presented);
        if (presented != target)
          log.error($sformatf("%s: presented in cycle %0d, not %0d", name, presented, target));
      end
      wait_pop_credit(slot, credit);
      if (lead == 0) begin
        credit_offset = credit - start;
        log.note($sformatf("credit of the pop in cycle %0d of the run", credit_offset));
      end else begin
        log.note($sformatf("extra instruction in cycle %0d, credit in %0d", presented, credit));
        if (credit - start != credit_offset)
          log.error($sformatf(
                    "%s: the credit comes in cycle %0d of the run, in the first run in %0d",
                    name,
                    credit - start,
                    credit_offset
                    ));
        expect_error_bit(ERR_FETCH_NO_ENTRY, name);
      end

      wait_kernel();
      if (!scoreboard.finished()) return;
      check_memory();
      check_status(32'h0);
      expect_no_marker(name);
    end
  endtask

  function automatic bit spent_at(pc_t spent[$], int address);
    foreach (spent[index]) if (int'(spent[index]) == address) return 1'b1;
    return 1'b0;
  endfunction

  // The credit of the load consumer's issue, and the two credits held behind a never-taken
  // branch, are each spent in the cycle they come, because the warp holds no other credit
  // then. A kernel of several warps follows with the same fetch timing.
  task automatic test_fetch_credit_same_cycle();
    string parts[2] = '{"pop credit", "held credit"};
    string lines[$];
    foreach (parts[part]) begin
      apply_reset(3);
      credit_lines(part == 1, 60, lines);
      lines.push_back(".knob fetch_same_cycle 1");
      if (!prepare_kernel(part == 1 ? "held_credit" : "pop_credit", lines)) return;
      void'(start_kernel());
      wait_kernel();
      log.note($sformatf(
               "%s: %0d instructions presented in the cycle of their credit",
               parts[part],
               fetch.same_cycle_pcs.size()
               ));
      for (int address = CREDIT_ENTRY + 5; address <= CREDIT_ENTRY + 5 + part; address++)
      if (!spent_at(fetch.same_cycle_pcs, address))
        log.error($sformatf(
                  "%s: pc %0h was not presented in the cycle of its credit", parts[part], address));
      if (!scoreboard.finished()) return;
      check_memory();
      check_status(32'h0);
      report_figures();
    end

    apply_reset(3);
    kernel_lines("branchy", lines);
    lines.push_back(".knob fetch_same_cycle 1");
    run_kernel("branchy", lines);
  endtask

  // a command of the warp, seen at the falling edge of the current cycle or a later one
  task automatic wait_command(int slot, gzws_pkg::fetch_cmd_e command, string name,
                              output longint cycle);
    int guard;
    guard = 0;
    while (!(fetch_ctrl_valid && fetch_ctrl.cmd == command &&
             (slot < 0 || int'(fetch_ctrl.warp) == slot)) && guard < 2000) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 2000) log.error($sformatf("%s: the command never comes", name));
    cycle = log.cycle;
  endtask

  // The cycles of the warp's START and of the REDIRECT of its jump are not known ahead, so a
  // first run finds them, and each later run presents an instruction a given number of cycles
  // before one of them. Every run starts from reset with the same random state. Two cycles
  // ahead the instruction is an error, one cycle ahead and in the cycle of the command it is
  // dropped without one.
  task automatic test_fetch_before_command();
    int leads[$] = '{-1, 2, 1, 0, 2, 1, 0};
    string lines[$];
    longint unsigned random_state;
    longint start;
    longint start_offset;
    longint redirect_offset;
    longint cycle;
    longint presented;
    int slot;
    credit_lines(1'b0, 60, lines, 1'b1);
    if (!prepare_kernel("before_command", lines)) return;
    foreach (leads[run]) begin
      bit at_start;
      int lead;
      string name;
      lead = leads[run];
      at_start = run >= 1 && run <= 3;
      name = run == 0 ? "first run" :
          $sformatf("%0d cycles before the %s", lead, at_start ? "START" : "REDIRECT");
      apply_reset(3);
      if (run == 0) random_state = random.state;
      else random.state = random_state;
      marker_dispatches = 0;
      void'(start_kernel());
      start = log.cycle;

      // START
      if (at_start) begin
        while (log.cycle < start + start_offset - longint'(lead) - 1) @(negedge clk);
        present_marker(slot, pc_t'(CREDIT_ENTRY), name, presented);
        if (presented != start + start_offset - longint'(lead))
          log.error($sformatf(
                    "%s: presented in cycle %0d, not %0d",
                    name,
                    presented - start,
                    start_offset - longint'(lead)
                    ));
      end
      wait_command(run == 0 ? -1 : slot, FETCH_START, name, cycle);
      if (run == 0) begin
        slot = int'(fetch_ctrl.warp);
        start_offset = cycle - start;
        log.note($sformatf("START of warp %0d in cycle %0d of the run", slot, start_offset));
      end else if (cycle - start != start_offset)
        log.error($sformatf(
                  "%s: START comes in cycle %0d of the run, in the first run in %0d",
                  name,
                  cycle - start,
                  start_offset
                  ));
      if (at_start && lead == 2) expect_error_bit(ERR_FETCH_DEAD_WARP, name);
      else if (at_start) begin
        wait_cycles(4);
        csr_expect(CSR_ERROR, 32'h0, name);
      end

      // REDIRECT
      if (run > 3) begin
        while (log.cycle < start + redirect_offset - longint'(lead) - 1) @(negedge clk);
        present_without_credit(slot, pc_t'(CREDIT_ENTRY + 5), name, presented);
        if (presented != start + redirect_offset - longint'(lead))
          log.error($sformatf(
                    "%s: presented in cycle %0d, not %0d",
                    name,
                    presented - start,
                    redirect_offset - longint'(lead)
                    ));
      end
      wait_command(slot, FETCH_REDIRECT, name, cycle);
      if (run == 0) begin
        redirect_offset = cycle - start;
        log.note($sformatf("REDIRECT in cycle %0d of the run", redirect_offset));
      end else if (cycle - start != redirect_offset)
        log.error($sformatf(
                  "%s: REDIRECT comes in cycle %0d of the run, in the first run in %0d",
                  name,
                  cycle - start,
                  redirect_offset
                  ));
      if (run > 3 && lead == 2) expect_error_bit(ERR_FETCH_NO_ENTRY, name);
      else if (run > 3) begin
        wait_cycles(4);
        csr_expect(CSR_ERROR, 32'h0, name);
      end

      wait_kernel();
      if (!scoreboard.finished()) return;
      check_memory();
      check_status(32'h0);
      report_figures();
      expect_no_marker(name);
    end
  endtask

  task automatic test_err_idle_record();
    writeback_t record;
    int guard;
    record = '0;
    record.tag.warp = warp_t'(2);
    record.tag.dst_valid = 1'b1;
    record.tag.dst_reg = reg_t'(5);
    record.write = 1'b1;
    record.lane_valid = '1;
    unit_models[1].inject_record(record);
    guard = 0;
    while (unit_models[1].taken_records == 0 && guard < 50) begin
      @(negedge clk);
      guard++;
    end
    if (unit_models[1].taken_records == 0) log.error("record for an idle warp is never taken");
    expect_error_bit(ERR_RECORD_IDLE_WARP, "idle record");
    run_named("basic");
  endtask

  function automatic void push_beat(launch_beat_t beat);
    launcher.items.push_back('{beat: beat, launch_index: -1, intruder: 1'b1,
                             first_of_group: 1'b0});
  endfunction

  function automatic launch_beat_t register_beat(int register_index, bit last);
    launch_beat_t beat;
    beat = '0;
    beat.last = last;
    beat.register_fields.register_index = reg_t'(register_index);
    beat.register_fields.data = '1;
    return beat;
  endfunction

  task automatic test_err_bad_header();
    int sizes[4] = '{0, NUM_WARPS + 1, 1, 1};
    int counts[4] = '{WARP_WIDTH, WARP_WIDTH, 0, WARP_WIDTH + 1};
    string lines[$];
    int position;
    for (int index = 0; index < 4; index++) begin
      push_beat(launcher.header(0, counts[index], 1, sizes[index], 1'b0));
      push_beat(register_beat(1, 1'b1));
      expect_no_start(12, "bad header");
      expect_error_bit(ERR_LAUNCH_BAD_HEADER, $sformatf(
                       "bad header size %0d count %0d", sizes[index], counts[index]));
    end

    // size that differs from the workgroup in use, inside a good launch
    kernel_lines("branchy", lines);
    if (!prepare_kernel("branchy", lines)) return;
    void'(start_kernel());
    position = -1;
    foreach (launcher.items[item]) if (launcher.items[item].launch_index == 1) position = item;
    launcher.items.insert(position,
                          '{
                              beat: launcher.header(0, 8, 0, 3, 1'b1),
                              launch_index: -1,
                              intruder: 1'b1,
                              first_of_group: 1'b0
                          });
    wait_kernel();
    if (!scoreboard.finished()) return;
    check_memory();
    check_status(32'h1 << ERR_LAUNCH_BAD_HEADER);
  endtask

  task automatic test_err_group_full();
    string lines[$];
    kernel_lines("stall_lsu", lines);
    if (!prepare_kernel("stall_lsu", lines)) return;
    unit_models[LSU].hold = 1'b1;
    void'(start_kernel());
    wait_started(1);
    push_beat(launcher.header(0, 16, 0, 1, 1'b0));
    push_beat(register_beat(1, 1'b1));
    expect_no_start(12, "group full");
    expect_error_bit(ERR_LAUNCH_GROUP_FULL, "group full");
    unit_models[LSU].hold = 1'b0;
    wait_kernel();
    if (!scoreboard.finished()) return;
    check_memory();
    check_status(32'h0);
  endtask

  task automatic test_err_beat_order();
    string lines[$];
    int position;
    push_beat(register_beat(1, 1'b1));
    expect_no_start(8, "register beat first");
    expect_error_bit(ERR_LAUNCH_BEAT_ORDER, "register beat first");

    // header in place of a register beat, the launch goes on
    kernel_lines("basic", lines);
    if (!prepare_kernel("basic", lines)) return;
    void'(start_kernel());
    position = 2;
    launcher.items.insert(position,
                          '{
                              beat: launcher.header(0, 8, 0, 1, 1'b1),
                              launch_index: -1,
                              intruder: 1'b1,
                              first_of_group: 1'b0
                          });
    wait_kernel();
    if (!scoreboard.finished()) return;
    check_memory();
    check_status(32'h1 << ERR_LAUNCH_BEAT_ORDER);
  endtask

  task automatic test_err_interleaved();
    string lines[$];
    kernel_lines("branchy", lines);
    lines.push_back(".knob launch_order interleave");
    run_kernel("branchy", lines);
  endtask

  // registers
  task automatic test_csr_basic();
    logic [31:0] data;
    logic error;
    csr_expect(CSR_ID, ID_VALUE, "ID");
    csr_expect(CSR_VERSION, 32'h0001_0000, "VERSION");
    csr_expect(CSR_CONFIG0, {8'(NUM_BANKS), 8'(NUM_LANES), 8'(WARP_WIDTH), 8'(NUM_WARPS)},
               "CONFIG0");
    csr_expect(
        CSR_CONFIG1, {
        VARIANT == VARIANT_C, 7'(GROUP_SIZE), 8'(STACK_DEPTH), 8'(NUM_REGS), 8'(NUM_COLLECTORS)},
        "CONFIG1");
    csr_expect(CSR_IRQ_ENABLE, 32'h3, "IRQ_ENABLE after reset");
    csr_expect(CSR_ERROR, 32'h0, "ERROR after reset");
    csr_expect(CSR_TRAP_STATUS, 32'h0, "TRAP_STATUS after reset");
    csr_expect(CSR_WARP_LIVE, 32'h0, "WARP_LIVE after reset");
    csr_expect(CSR_SUBWARPS, 32'h0, "SUBWARPS after reset");
    apb_transfer(1'b0, CSR_UNMAPPED, '0, data, error);
    if (!error || data != 0) log.error("no pslverr or non-zero data on an unmapped read");
    apb_transfer(1'b0, CSR_ID + 12'h2, '0, data, error);
    if (!error) log.error("no pslverr on a read at an offset that is not a multiple of four");
    apb_transfer(1'b1, CSR_UNMAPPED, 32'hFFFF_FFFF, data, error);
    if (!error) log.error("no pslverr on an unmapped write");
    csr_write(CSR_ID, 32'h0);
    csr_expect(CSR_ID, ID_VALUE, "ID after a write");
    csr_write(CSR_IRQ_ENABLE, 32'h0);
    csr_expect(CSR_IRQ_ENABLE, 32'h0, "IRQ_ENABLE written 0");
    csr_write(CSR_IRQ_ENABLE, 32'h3);
    csr_expect(CSR_IRQ_ENABLE, 32'h3, "IRQ_ENABLE written 3");
    if (irq !== 1'b0) log.error("irq high with nothing pending");
  endtask

  task automatic test_csr_counters();
    logic [31:0] idle_first;
    logic [31:0] idle_second;
    logic [31:0] live;
    string lines[$];
    run_named("basic");
    csr_write(CSR_SUBWARPS, 32'h0);
    csr_expect(CSR_SUBWARPS, 32'h0, "SUBWARPS after a write");
    csr_expect(CSR_WARP_LIVE, 32'h0, "WARP_LIVE with every warp done");
    csr_read(CSR_IDLE_CYCLES, idle_first);
    wait_cycles(20);
    csr_read(CSR_IDLE_CYCLES, idle_second);
    if (idle_second != idle_first)
      log.error($sformatf(
                "IDLE_CYCLES counts with no warp live (%0d then %0d)", idle_first, idle_second));

    // live mask and idle count while a warp waits on the LSU
    kernel_lines("stall_lsu", lines);
    if (!prepare_kernel("stall_lsu", lines)) return;
    unit_models[LSU].hold = 1'b1;
    void'(start_kernel());
    wait_started(1);
    wait_cycles(30);
    csr_read(CSR_WARP_LIVE, live);
    if (live != (32'h1 << scoreboard.launch_slot[0]))
      log.error($sformatf(
                "WARP_LIVE reads %h with warp %0d running", live, scoreboard.launch_slot[0]));
    csr_read(CSR_IDLE_CYCLES, idle_first);
    wait_cycles(20);
    csr_read(CSR_IDLE_CYCLES, idle_second);
    if (idle_second < idle_first + 20)
      log.error($sformatf(
                "IDLE_CYCLES grows from %0d to %0d over 23 stalled cycles", idle_first, idle_second
                ));
    csr_write(CSR_IDLE_CYCLES, 32'h5);
    csr_read(CSR_IDLE_CYCLES, idle_first);
    if (idle_first > 8)
      log.error($sformatf("IDLE_CYCLES reads %0d three cycles after a write", idle_first));
    unit_models[LSU].hold = 1'b0;
    wait_kernel();
    csr_expect(CSR_WARP_LIVE, 32'h0, "WARP_LIVE after the warp is done");
  endtask

  task automatic test_csr_trap();
    logic [31:0] status;
    int first_slot;
    run_named("illegal");
    first_slot = scoreboard.launch_slot[0];
    csr_expect(CSR_TRAP_STATUS, 32'h21, "TRAP_STATUS after an illegal instruction");
    csr_expect(CSR_TRAP_WARP, first_slot, "TRAP_WARP");
    csr_expect(CSR_TRAP_PC, 32'd1, "TRAP_PC");

    // a second trap sets overflow and keeps the record
    run_named("overflow", 1'b0);
    csr_expect(CSR_TRAP_STATUS, 32'h23, "TRAP_STATUS after a second trap");
    csr_expect(CSR_TRAP_WARP, first_slot, "TRAP_WARP after a second trap");
    csr_expect(CSR_TRAP_PC, 32'd1, "TRAP_PC after a second trap");

    // irq follows IRQ_ENABLE
    @(negedge clk);
    if (irq !== 1'b1) log.error("irq low with a trap pending");
    csr_write(CSR_IRQ_ENABLE, 32'h2);
    @(negedge clk);
    if (irq !== 1'b0) log.error("irq high with traps disabled");
    csr_write(CSR_IRQ_ENABLE, 32'h3);
    @(negedge clk);
    if (irq !== 1'b1) log.error("irq low with traps enabled again");
    csr_write(CSR_TRAP_STATUS, 32'h3);
    csr_read(CSR_TRAP_STATUS, status);
    if (status[1:0] != 2'b00) log.error($sformatf("TRAP_STATUS reads %h after clearing", status));
    @(negedge clk);
    if (irq !== 1'b0) log.error("irq high after the trap is cleared");

    // a fresh trap is recorded after the clear
    run_named("overflow", 1'b0);
    csr_read(CSR_TRAP_STATUS, status);
    if (status[1:0] != 2'b01 || status[5:4] != TRAP_STACK_OVERFLOW)
      log.error($sformatf("TRAP_STATUS reads %h after an overflow trap", status));
  endtask

  // resets
  task automatic test_reset_alone();
    logic [31:0] data;
    apply_reset(6);

    // transfers offered during reset must not be taken
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    models_on = 1'b0;
    launch_valid = 1'b1;
    launch_beat = launcher.header(0, 8, 0, 1, 1'b1);
    apb_psel = 1'b1;
    apb_paddr = CSR_ID;
    repeat (2) @(posedge clk);
    #1;
    apb_penable = 1'b1;
    repeat (4) @(posedge clk);
    #1;
    launch_valid = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    fetch.reset();
    foreach (unit_models[unit]) unit_models[unit].reset();
    launcher.reset();
    rst_n = 1'b1;
    models_on = 1'b1;
    wait_cycles(4);
    if (launcher.headers_taken != 0 || scoreboard.next_start != 0)
      log.error("a launch beat offered in reset was taken");
    csr_read(CSR_ID, data);
    if (data != ID_VALUE) log.error($sformatf("ID reads %h after reset", data));
    run_named("basic");
  endtask

  task automatic test_reset_first_cycle();
    logic [31:0] data;
    logic error;
    string lines[$];
    bit ready_first;
    bit ready_second;
    kernel_lines("basic", lines);
    if (!prepare_kernel("basic", lines)) return;
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    models_on = 1'b0;
    launch_valid = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    fetch.reset();
    foreach (unit_models[unit]) unit_models[unit].reset();
    launcher.reset();
    void'(start_kernel());
    launcher.no_gap = 1'b1;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    models_on = 1'b1;
    fork
      apb_transfer(1'b0, CSR_ID, '0, data, error, 1'b1);
      begin
        @(negedge clk);
        ready_first = launch_valid && launch_ready;
        if (!launch_valid) log.error("launch beat not presented in the first cycle");
        @(negedge clk);
        ready_second = launch_valid && launch_ready;
      end
    join
    if (ready_first) log.error("launch beat taken in the first cycle after reset");
    if (!ready_second) log.error("launch beat not taken in the second cycle after reset");
    if (error || data != ID_VALUE)
      log.error($sformatf("APB read in the first cycle: %h, pslverr %b", data, error));
    wait_kernel();
    if (!scoreboard.finished()) return;
    check_memory();
    check_status(32'h0);
    report_figures();
  endtask

  task automatic test_reset_traffic();
    string lines[$];
    kernel_lines("branchy", lines);
    lines.push_back(".knob reset_at 150");
    run_kernel("branchy", lines);
  endtask

  task automatic run_test();
    string path;
    case (test_name)
      "kernel": begin
        if (!$value$plusargs("kernel=%s", path)) log.error("+kernel=PATH is missing");
        else run_kernel(path, '{});
      end
      "basic": run_named("basic");
      "branchy": run_named("branchy");
      "nest_full": run_named("nest_full");
      "stack_overflow": run_named("overflow");
      "barrier_exited": run_named("barrier_exited");
      "err_dead_warp": test_err_dead_warp();
      "err_no_entry": test_err_no_entry();
      "err_held_credit": test_err_held_credit();
      "err_pop_credit": test_err_pop_credit();
      "err_no_entry_held": test_err_no_entry_held();
      "fetch_credit_same_cycle": test_fetch_credit_same_cycle();
      "fetch_before_command": test_fetch_before_command();
      "err_idle_record": test_err_idle_record();
      "err_bad_header": test_err_bad_header();
      "err_group_full": test_err_group_full();
      "err_beat_order": test_err_beat_order();
      "err_interleaved": test_err_interleaved();
      "csr_basic": test_csr_basic();
      "csr_counters": test_csr_counters();
      "csr_trap": test_csr_trap();
      "reset_alone": test_reset_alone();
      "reset_first_cycle": test_reset_first_cycle();
      "reset_traffic": test_reset_traffic();
      default: log.error({"unknown test ", test_name});
    endcase
  endtask

  // a failed test ends the run in the last final block, after the probes have reported
  final begin
    if (!test_reported) $display("%sFAIL: simulation stopped before the test ended", log.prefix);
    if (!test_reported || log.error_count != 0) gzws_run_end_pkg::failures++;
    gzws_run_end_pkg::close();
  end

  initial begin
    gzws_run_end_pkg::parties++;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "kernel";
    gzws_run_end_pkg::run_name = $sformatf("test %s seed %0d", test_name, seed);
    // diagnosis only: lets the model checks run past a failing bound assertion
    if ($test$plusargs("assert_off")) $assertoff;
    random = new(longint'(seed));
    fetch  = new(random, log);
    foreach (unit_models[unit]) unit_models[unit] = new(unit, random, log);
    launcher = new(random);
    kernel = new(seed, log);
    scoreboard = new(kernel.model, log);
    watchdog_limit = 200000;
    models_on = 1'b0;
    ready_low_cycles = 0;
    duplicates = 0;
    duplicate_writes = 0;
    beat_wait_longest = 0;
    apply_reset(5);
    run_test();
    test_reported = 1'b1;
    if (!STANDALONE) begin
      if (log.error_count == 0) log.note({"test ", test_name, " passed"});
      else
        log.note($sformatf(
                 "test %s failed: %s (%0d errors)", test_name, log.first_error, log.error_count));
    end else if (log.error_count == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %s (%0d errors)", log.first_error, log.error_count);
      $finish;
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
