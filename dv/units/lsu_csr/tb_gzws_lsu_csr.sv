module tb_gzws_lsu_csr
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
    `include "gzws_types.svh"
    ,
    `include "gzws_lsu_types.svh"
);

  // the bound checker samples rst_n, and helpers take int arguments and use their low bits
  /* verilator lint_off SYNCASYNCNET */
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDPARAM */

  typedef logic [31:0] word_t;

  // offsets and values of the register manual
  localparam int OFFSET_ID = 'h000;
  localparam int OFFSET_VERSION = 'h004;
  localparam int OFFSET_CONFIG0 = 'h008;
  localparam int OFFSET_CONFIG1 = 'h00C;
  localparam int OFFSET_CONTROL = 'h010;
  localparam int OFFSET_STATUS = 'h014;
  localparam int OFFSET_ERROR_STATUS = 'h020;
  localparam int OFFSET_ERROR_ADDRESS = 'h024;
  localparam int OFFSET_ERROR = 'h030;
  localparam int OFFSET_IRQ_ENABLE = 'h034;
  localparam int OFFSET_LOADS = 'h040;
  localparam int OFFSET_STORES = 'h044;
  localparam int OFFSET_ACCESSES = 'h048;
  localparam int OFFSET_HITS = 'h04C;
  localparam int OFFSET_MERGES = 'h050;
  localparam int OFFSET_MISSES = 'h054;
  localparam int OFFSET_STALL_INSTALL = 'h058;
  localparam int OFFSET_STALL_QUEUE = 'h070;
  localparam int COUNTERS = 13;
  localparam word_t ID_GZLS = 32'h475A_4C53;
  localparam word_t VERSION_1_0 = 32'h0001_0000;
  localparam int LINE_SHIFT = 2 + $clog2(NUM_LANES);

  localparam int RANDOM_CYCLES = 6000;

  logic            clk;
  logic            rst_n;
  logic            apb_psel;
  logic            apb_penable;
  logic            apb_pwrite;
  logic     [11:0] apb_paddr;
  word_t           apb_pwdata;
  word_t           apb_prdata;
  logic            apb_pready;
  logic            apb_pslverr;
  logic            irq;
  logic            addr_csr_accept_valid;
  lsu_op_e         addr_csr_accept_op;
  logic            addr_csr_busy;
  logic            coalesce_csr_illegal;
  outcome_e        tags_csr_outcome;
  logic            fill_csr_read_error;
  line_t           fill_csr_error_line;
  logic            fill_csr_protocol_error;
  logic            fill_csr_busy;
  logic            memq_csr_write_error;
  logic            memq_csr_protocol_error;
  logic            memq_csr_busy;
  logic            mshr_csr_busy;
  logic            gather_csr_busy;
  logic            csr_addr_hold;
  logic            csr_tags_invalidate;

  gzws_lsu_csr #(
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
      .apb_psel               (apb_psel),
      .apb_penable            (apb_penable),
      .apb_pwrite             (apb_pwrite),
      .apb_paddr              (apb_paddr),
      .apb_pwdata             (apb_pwdata),
      .apb_prdata             (apb_prdata),
      .apb_pready             (apb_pready),
      .apb_pslverr            (apb_pslverr),
      .irq                    (irq),
      .addr_csr_accept_valid  (addr_csr_accept_valid),
      .addr_csr_accept_op     (addr_csr_accept_op),
      .addr_csr_busy          (addr_csr_busy),
      .coalesce_csr_illegal   (coalesce_csr_illegal),
      .tags_csr_outcome       (tags_csr_outcome),
      .fill_csr_read_error    (fill_csr_read_error),
      .fill_csr_error_line    (fill_csr_error_line),
      .fill_csr_protocol_error(fill_csr_protocol_error),
      .fill_csr_busy          (fill_csr_busy),
      .memq_csr_write_error   (memq_csr_write_error),
      .memq_csr_protocol_error(memq_csr_protocol_error),
      .memq_csr_busy          (memq_csr_busy),
      .mshr_csr_busy          (mshr_csr_busy),
      .gather_csr_busy        (gather_csr_busy),
      .csr_addr_hold          (csr_addr_hold),
      .csr_tags_invalidate    (csr_tags_invalidate)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // reference model of the register manual
  bit             model_pready;
  word_t          model_prdata;
  bit             model_pslverr;
  bit             model_invalidating;
  bit             model_armed;
  bit             model_valid;
  bit             model_overflow;
  int             model_cause;
  word_t          model_address;
  bit       [3:0] model_error;
  bit       [3:0] model_irq_enable;
  bit             model_irq;
  outcome_e       model_outcome;
  word_t          model_counter      [COUNTERS];

  int             checks_passed;
  int             checks_failed;
  string          test_name;

  // events seen, so that a random run that never reaches a case fails
  int             seen_invalidations;
  int             seen_records;
  int             seen_several;
  int             seen_clear_races;
  int             seen_count_clears;

  function automatic void model_reset();
    model_pready = 1'b0;
    model_prdata = '0;
    model_pslverr = 1'b0;
    model_invalidating = 1'b0;
    model_armed = 1'b0;
    model_valid = 1'b0;
    model_overflow = 1'b0;
    model_cause = 0;
    model_address = '0;
    model_error = '0;
    model_irq_enable = 4'hF;
    model_irq = 1'b0;
    model_outcome = OUTCOME_IDLE;
    foreach (model_counter[index]) model_counter[index] = '0;
  endfunction

  function automatic bit units_idle();
    return !addr_csr_busy && !gather_csr_busy && !mshr_csr_busy && !fill_csr_busy;
  endfunction

  // value and error flag of a read at an offset, in the current cycle
  function automatic void model_read(input int offset, output word_t value, output bit error);
    bit busy;
    busy  = addr_csr_busy || gather_csr_busy;
    value = '0;
    error = 1'b0;
    case (offset)
      OFFSET_ID: value = ID_GZLS;
      OFFSET_VERSION: value = VERSION_1_0;
      OFFSET_CONFIG0: value = (MSHR_TARGETS << 24) | (NUM_MSHRS << 16) | (L1_WAYS << 8) | L1_SETS;
      OFFSET_CONFIG1:
      value = (NUM_WARPS << 24) | (NUM_LANES << 16) | (MEM_QUEUE_DEPTH << 8) | NUM_SLOTS;
      OFFSET_CONTROL: value = '0;
      OFFSET_STATUS: begin
        value[0] = busy;
        value[1] = model_invalidating;
        value[2] = !busy && !mshr_csr_busy && !fill_csr_busy && !memq_csr_busy;
      end
      OFFSET_ERROR_STATUS: value = {25'b0, 3'(model_cause), 2'b0, model_overflow, model_valid};
      OFFSET_ERROR_ADDRESS: value = model_address;
      OFFSET_ERROR: value = 32'(model_error);
      OFFSET_IRQ_ENABLE: value = 32'(model_irq_enable);
      default: begin
        if (offset >= OFFSET_LOADS && offset <= OFFSET_STALL_QUEUE && offset % 4 == 0) begin
          value = model_counter[(offset-OFFSET_LOADS)/4];
        end else begin
          error = 1'b1;
        end
      end
    endcase
  endfunction

  // advances the model over the cycle that ends at this edge
  function automatic void model_step();
    bit          access;
    bit          write;
    int          offset;
    word_t       value;
    bit          error;
    int          events;
    int          cause;
    bit          valid_kept;
    bit          count      [COUNTERS];
    bit    [3:0] error_new;
    bit          next_irq;

    access = apb_psel && apb_penable && !model_pready;
    write = access && apb_pwrite;
    offset = int'(apb_paddr);
    next_irq = (model_error & model_irq_enable) != 0;

    // a read returns the register values of its first access cycle
    model_read(offset, value, error);

    // errors, lowest cause first
    events = int'(fill_csr_read_error) + int'(memq_csr_write_error) +
        int'(fill_csr_protocol_error) + int'(memq_csr_protocol_error) + int'(coalesce_csr_illegal);
    cause = fill_csr_read_error ? 1 : memq_csr_write_error ? 2 :
        (fill_csr_protocol_error || memq_csr_protocol_error) ? 3 : coalesce_csr_illegal ? 4 : 0;
    valid_kept = model_valid && !(write && offset == OFFSET_ERROR_STATUS && apb_pwdata[0]);
    if (events > 1) seen_several++;
    if (events != 0 && model_valid && !valid_kept) seen_clear_races++;
    if ((events != 0 && valid_kept) || events > 1) begin
      model_overflow = 1'b1;
    end else if (write && offset == OFFSET_ERROR_STATUS && apb_pwdata[1]) begin
      model_overflow = 1'b0;
    end
    if (events != 0 && !valid_kept) begin
      seen_records++;
      model_valid   = 1'b1;
      model_cause   = cause;
      model_address = fill_csr_read_error ? word_t'(fill_csr_error_line) << LINE_SHIFT : '0;
    end else if (!valid_kept) begin
      model_valid   = 1'b0;
      model_cause   = 0;
      model_address = '0;
    end

    error_new = model_error;
    if (write && offset == OFFSET_ERROR) error_new = error_new & ~apb_pwdata[3:0];
    error_new[0] |= fill_csr_read_error;
    error_new[1] |= memq_csr_write_error;
    error_new[2] |= fill_csr_protocol_error || memq_csr_protocol_error;
    error_new[3] |= coalesce_csr_illegal;

    // counters, tag outcomes one cycle late
    count[0] = addr_csr_accept_valid && addr_csr_accept_op == OP_LOAD;
    count[1] = addr_csr_accept_valid && addr_csr_accept_op == OP_STORE;
    count[2] = model_outcome inside {[OUTCOME_LOAD_HIT : OUTCOME_STORE_PENDING]};
    count[3] = model_outcome inside {OUTCOME_LOAD_HIT, OUTCOME_STORE_HIT};
    count[4] = model_outcome == OUTCOME_LOAD_MERGE;
    count[5] = model_outcome == OUTCOME_LOAD_MISS;
    for (int stall = 0; stall < 7; stall++) begin
      count[6+stall] = int'(model_outcome) == int'(OUTCOME_STALL_INSTALL) + stall;
    end
    for (int index = 0; index < COUNTERS; index++) begin
      if (write && offset == OFFSET_LOADS + 4 * index) begin
        if (count[index]) seen_count_clears++;
        model_counter[index] = '0;
      end else if (count[index]) begin
        model_counter[index] = model_counter[index] + 1;
      end
    end
    model_outcome = tags_csr_outcome;

    // invalidation
    if (model_armed && units_idle()) begin
      seen_invalidations++;
      model_invalidating = 1'b0;
      model_armed = 1'b0;
    end else begin
      model_armed = model_invalidating;
      if (write && offset == OFFSET_CONTROL && apb_pwdata[0]) model_invalidating = 1'b1;
    end

    // bus
    if (access) begin
      model_prdata  = apb_pwrite ? '0 : value;
      model_pslverr = error;
    end
    model_pready = access;
    if (write && offset == OFFSET_IRQ_ENABLE) model_irq_enable = apb_pwdata[3:0];
    model_error = error_new;
    model_irq   = next_irq;
  endfunction

  // checks
  function automatic void expect_true(bit condition, string what);
    if (condition) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (checks_failed <= 20) $display("%0t %s: %s", $time, test_name, what);
    end
  endfunction

  function automatic void check_cycle();
    expect_true(apb_pready == model_pready, $sformatf(
                "pready %0b, expected %0b", apb_pready, model_pready));
    if (model_pready) begin
      expect_true(apb_prdata == model_prdata && apb_pslverr == model_pslverr, $sformatf(
                  "read of 0x%03h gave 0x%08h/%0b, expected 0x%08h/%0b",
                  apb_paddr,
                  apb_prdata,
                  apb_pslverr,
                  model_prdata,
                  model_pslverr
                  ));
    end
    expect_true(irq == model_irq, $sformatf("irq %0b, expected %0b", irq, model_irq));
    expect_true(csr_addr_hold == model_invalidating, "csr_addr_hold is not the invalidating state");
    expect_true(csr_tags_invalidate == (model_armed && units_idle()), $sformatf(
                "csr_tags_invalidate %0b, expected %0b",
                csr_tags_invalidate,
                model_armed && units_idle()
                ));
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      check_cycle();
      model_step();
    end else begin
      expect_true(!apb_pready && !irq && !csr_addr_hold && !csr_tags_invalidate,
                  "an output left its reset value in reset");
    end
  end

  always @(negedge rst_n) model_reset();

  // drivers
  typedef enum int {
    BUS_IDLE,
    BUS_SETUP,
    BUS_ACCESS,
    BUS_DONE
  } bus_state_e;

  bus_state_e bus_state;

  task automatic clear_inputs();
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    clear_events();
    addr_csr_busy   = 1'b0;
    fill_csr_busy   = 1'b0;
    memq_csr_busy   = 1'b0;
    mshr_csr_busy   = 1'b0;
    gather_csr_busy = 1'b0;
  endtask

  task automatic clear_events();
    addr_csr_accept_valid = 1'b0;
    addr_csr_accept_op = OP_LOAD;
    coalesce_csr_illegal = 1'b0;
    tags_csr_outcome = OUTCOME_IDLE;
    fill_csr_read_error = 1'b0;
    fill_csr_error_line = '0;
    fill_csr_protocol_error = 1'b0;
    memq_csr_write_error = 1'b0;
    memq_csr_protocol_error = 1'b0;
  endtask

  // inputs change one time unit after the edge
  task automatic cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic apply_reset();
    #2;
    rst_n = 1'b0;
    clear_inputs();
    bus_state = BUS_IDLE;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // one transfer from setup to completion; returns in the cycle after pready
  task automatic apb_transfer(input int offset, input bit write, input word_t data,
                              output word_t read_data, output bit error);
    int wait_cycles;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = 12'(offset);
    apb_pwdata = data;
    cycle();
    apb_penable = 1'b1;
    cycle();
    wait_cycles = 0;
    while (!apb_pready && wait_cycles < 4) begin
      cycle();
      wait_cycles++;
    end
    expect_true(apb_pready && wait_cycles == 0, $sformatf(
                "transfer at 0x%03h took %0d extra cycles", offset, wait_cycles));
    read_data = apb_prdata;
    error = apb_pslverr;
    cycle();
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic apb_read(input int offset, output word_t data);
    bit error;
    apb_transfer(offset, 1'b0, '0, data, error);
    expect_true(!error, $sformatf("read of 0x%03h got an error response", offset));
  endtask

  task automatic apb_write(input int offset, input word_t data);
    word_t read_data;
    bit    error;
    apb_transfer(offset, 1'b1, data, read_data, error);
    expect_true(!error && read_data == '0, $sformatf(
                "write of 0x%03h got 0x%08h/%0b", offset, read_data, error));
  endtask

  task automatic expect_read(input int offset, input word_t expected);
    word_t data;
    apb_read(offset, data);
    expect_true(data == expected, $sformatf(
                "0x%03h read 0x%08h, expected 0x%08h", offset, data, expected));
  endtask

  // one cycle of error pulses, then quiet
  task automatic pulse_errors(bit read, bit write, bit protocol_fill, bit protocol_memq, bit opcode,
                              int line);
    fill_csr_read_error = read;
    fill_csr_error_line = line_t'(line);
    memq_csr_write_error = write;
    fill_csr_protocol_error = protocol_fill;
    memq_csr_protocol_error = protocol_memq;
    coalesce_csr_illegal = opcode;
    cycle();
    clear_events();
  endtask

  // identification, configuration and reset values
  task automatic test_identity();
    apply_reset();
    expect_read(OFFSET_ID, ID_GZLS);
    expect_read(OFFSET_VERSION, VERSION_1_0);
    expect_read(OFFSET_CONFIG0, {8'(MSHR_TARGETS), 8'(NUM_MSHRS), 8'(L1_WAYS), 8'(L1_SETS)});
    expect_read(OFFSET_CONFIG1, {8'(NUM_WARPS), 8'(NUM_LANES), 8'(MEM_QUEUE_DEPTH), 8'(NUM_SLOTS)});
    expect_read(OFFSET_CONTROL, '0);
    expect_read(OFFSET_STATUS, 32'h4);
    expect_read(OFFSET_ERROR_STATUS, '0);
    expect_read(OFFSET_ERROR_ADDRESS, '0);
    expect_read(OFFSET_ERROR, '0);
    expect_read(OFFSET_IRQ_ENABLE, 32'hF);
    for (int offset = OFFSET_LOADS; offset <= OFFSET_STALL_QUEUE; offset += 4) begin
      expect_read(offset, '0);
    end

    // read-only registers ignore writes without an error
    apb_write(OFFSET_ID, 32'h1234_5678);
    apb_write(OFFSET_CONFIG0, '1);
    apb_write(OFFSET_STATUS, '1);
    apb_write(OFFSET_ERROR_ADDRESS, '1);
    expect_read(OFFSET_ID, ID_GZLS);
    expect_read(OFFSET_CONFIG0, {8'(MSHR_TARGETS), 8'(NUM_MSHRS), 8'(L1_WAYS), 8'(L1_SETS)});
    expect_read(OFFSET_ERROR_ADDRESS, '0);
    expect_read(OFFSET_IRQ_ENABLE, 32'hF);
    apb_write(OFFSET_IRQ_ENABLE, 32'hFFFF_FFF5);
    expect_read(OFFSET_IRQ_ENABLE, 32'h5);
  endtask

  // unmapped offsets answer with an error and read zero, and writes to them change nothing
  task automatic test_unmapped();
    int offsets[12] = '{
        'h002,
        'h011,
        'h018,
        'h01C,
        'h028,
        'h02C,
        'h038,
        'h03C,
        'h042,
        'h074,
        'h080,
        'hFFC
    };
    word_t data;
    bit error;
    apply_reset();
    foreach (offsets[index]) begin
      apb_transfer(offsets[index], 1'b0, '0, data, error);
      expect_true(error && data == '0, $sformatf(
                  "read of 0x%03h gave 0x%08h/%0b", offsets[index], data, error));
      apb_transfer(offsets[index], 1'b1, '1, data, error);
      expect_true(error && data == '0, $sformatf(
                  "write of 0x%03h gave 0x%08h/%0b", offsets[index], data, error));
    end
    expect_read(OFFSET_IRQ_ENABLE, 32'hF);
    expect_read(OFFSET_STATUS, 32'h4);
    expect_read(OFFSET_LOADS, '0);
  endtask

  // error record, sticky bits and interrupt
  task automatic test_errors();
    apply_reset();
    pulse_errors(1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 'h123);
    expect_true(!irq, "irq rose in the cycle after the error, before ERROR was registered");
    cycle();
    expect_true(irq, "irq low two cycles after a read error");
    expect_read(OFFSET_ERROR_STATUS, 32'h11);
    expect_read(OFFSET_ERROR_ADDRESS, 32'h123 << LINE_SHIFT);
    expect_read(OFFSET_ERROR, 32'h1);

    // a later error sets OVERFLOW and keeps the record
    pulse_errors(1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 0);
    expect_read(OFFSET_ERROR_STATUS, 32'h13);
    expect_read(OFFSET_ERROR_ADDRESS, 32'h123 << LINE_SHIFT);
    expect_read(OFFSET_ERROR, 32'h9);

    // zero leaves bits, one clears, the cause and address go with VALID
    apb_write(OFFSET_ERROR, 32'h0);
    expect_read(OFFSET_ERROR, 32'h9);
    apb_write(OFFSET_ERROR_STATUS, 32'h1);
    expect_read(OFFSET_ERROR_STATUS, 32'h2);
    expect_read(OFFSET_ERROR_ADDRESS, '0);
    apb_write(OFFSET_ERROR_STATUS, 32'h2);
    expect_read(OFFSET_ERROR_STATUS, '0);
    apb_write(OFFSET_ERROR, 32'h1);
    expect_read(OFFSET_ERROR, 32'h8);

    // the interrupt follows the enables
    apb_write(OFFSET_IRQ_ENABLE, 32'h7);
    cycle();
    expect_true(!irq, "irq high with the OPCODE source disabled");
    apb_write(OFFSET_IRQ_ENABLE, 32'h8);
    cycle();
    expect_true(irq, "irq low with the OPCODE source enabled");
    apb_write(OFFSET_ERROR, 32'hF);
    cycle();
    expect_true(!irq, "irq high with no error bit");

    // several errors in one cycle: lowest cause and OVERFLOW
    pulse_errors(1'b0, 1'b1, 1'b1, 1'b0, 1'b1, 'h55);
    expect_read(OFFSET_ERROR_STATUS, 32'h23);
    expect_read(OFFSET_ERROR_ADDRESS, '0);
    expect_read(OFFSET_ERROR, 32'hE);
    apb_write(OFFSET_ERROR_STATUS, 32'h3);
    apb_write(OFFSET_ERROR, 32'hF);

    // the two protocol sources in one cycle are two errors
    pulse_errors(1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 0);
    expect_read(OFFSET_ERROR_STATUS, 32'h33);
    expect_read(OFFSET_ERROR, 32'h4);
    apb_write(OFFSET_ERROR_STATUS, 32'h3);
    pulse_errors(1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 'h3F);
    expect_read(OFFSET_ERROR_STATUS, 32'h13);
    expect_read(OFFSET_ERROR_ADDRESS, 32'h3F << LINE_SHIFT);
    expect_read(OFFSET_ERROR, 32'hF);

    // a clear of VALID in the cycle of an error records the new error
    fork
      apb_write(OFFSET_ERROR_STATUS, 32'h3);
      begin
        cycle();
        pulse_errors(1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 0);
      end
    join
    expect_read(OFFSET_ERROR_STATUS, 32'h21);

    // an error while VALID stays set and a clear of OVERFLOW: OVERFLOW stays
    fork
      apb_write(OFFSET_ERROR_STATUS, 32'h2);
      begin
        cycle();
        pulse_errors(1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 0);
      end
    join
    expect_read(OFFSET_ERROR_STATUS, 32'h23);

    // an error and a clear of its own bit: the bit stays
    fork
      apb_write(OFFSET_ERROR, 32'hF);
      begin
        cycle();
        pulse_errors(1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 0);
      end
    join
    expect_read(OFFSET_ERROR, 32'h8);
  endtask

  // counters by event, tag outcomes counted in the cycle after they occur
  task automatic test_counters();
    outcome_e outcomes[$];
    apply_reset();
    addr_csr_accept_valid = 1'b1;
    addr_csr_accept_op = OP_LOAD;
    repeat (3) cycle();
    addr_csr_accept_op = OP_STORE;
    repeat (2) cycle();
    addr_csr_accept_op = OP_ILLEGAL;
    cycle();
    addr_csr_accept_valid = 1'b0;
    addr_csr_accept_op = OP_LOAD;
    cycle();

    // two of each outcome
    for (int repetition = 0; repetition < 2; repetition++) begin
      for (int outcome = 0; outcome <= int'(OUTCOME_STALL_QUEUE); outcome++) begin
        tags_csr_outcome = outcome_e'(outcome);
        cycle();
      end
    end
    tags_csr_outcome = OUTCOME_IDLE;
    repeat (2) cycle();
    expect_read(OFFSET_LOADS, 3);
    expect_read(OFFSET_STORES, 2);
    expect_read(OFFSET_ACCESSES, 12);
    expect_read(OFFSET_HITS, 4);
    expect_read(OFFSET_MERGES, 2);
    expect_read(OFFSET_MISSES, 2);
    for (int offset = OFFSET_STALL_INSTALL; offset <= OFFSET_STALL_QUEUE; offset += 4) begin
      expect_read(offset, 2);
    end

    // any write clears, and wins over a count in the same cycle
    apb_write(OFFSET_LOADS, 32'hDEAD_BEEF);
    expect_read(OFFSET_LOADS, 0);
    expect_read(OFFSET_STORES, 2);
    fork
      apb_write(OFFSET_STORES, 32'h0);
      begin
        cycle();
        addr_csr_accept_valid = 1'b1;
        addr_csr_accept_op = OP_STORE;
        cycle();
        addr_csr_accept_valid = 1'b0;
      end
    join
    expect_read(OFFSET_STORES, 0);

    // the outcome of the cycle before the write's is the one the write drops
    fork
      apb_write(OFFSET_MISSES, 32'h0);
      begin
        tags_csr_outcome = OUTCOME_LOAD_MISS;
        cycle();
        tags_csr_outcome = OUTCOME_IDLE;
      end
    join
    expect_read(OFFSET_MISSES, 0);
  endtask

  // invalidation waits for the four units and pulses once
  task automatic test_invalidate();
    bit busy_order[4][4] = '{'{1, 1, 1, 1}, '{0, 1, 1, 1}, '{0, 0, 1, 1}, '{0, 0, 0, 1}};
    int pulses;
    apply_reset();
    addr_csr_busy   = 1'b1;
    gather_csr_busy = 1'b1;
    mshr_csr_busy   = 1'b1;
    fill_csr_busy   = 1'b1;
    memq_csr_busy   = 1'b1;
    expect_true(!csr_addr_hold, "hold before the command");
    apb_write(OFFSET_CONTROL, 32'h1);
    expect_true(csr_addr_hold, "no hold after the command");
    expect_read(OFFSET_STATUS, 32'h3);
    expect_read(OFFSET_CONTROL, '0);

    // a second command while one runs is ignored
    apb_write(OFFSET_CONTROL, 32'h1);
    pulses = 0;
    foreach (busy_order[step]) begin
      addr_csr_busy   = busy_order[step][0];
      gather_csr_busy = busy_order[step][1];
      mshr_csr_busy   = busy_order[step][2];
      fill_csr_busy   = busy_order[step][3];
      repeat (3) begin
        #1;
        if (csr_tags_invalidate) pulses++;
        cycle();
      end
    end
    expect_true(pulses == 0, "invalidated while a unit was busy");
    expect_true(csr_addr_hold, "hold ended before the invalidation");

    // the request queue does not hold the invalidation back
    fill_csr_busy = 1'b0;
    #1;
    expect_true(csr_tags_invalidate, "no invalidation with the units idle");
    cycle();
    expect_true(!csr_tags_invalidate && !csr_addr_hold, "invalidation longer than one cycle");
    expect_read(OFFSET_STATUS, 32'h0);
    memq_csr_busy = 1'b0;
    expect_read(OFFSET_STATUS, 32'h4);

    // idle unit: the pulse comes in the second cycle of the hold
    apb_write(OFFSET_CONTROL, 32'h0);
    expect_true(!csr_addr_hold, "a write of zero started an invalidation");
    fork
      apb_write(OFFSET_CONTROL, 32'h1);
      begin
        repeat (3) cycle();
        #1;
        expect_true(csr_addr_hold && csr_tags_invalidate, "idle unit not invalidated at once");
        cycle();
      end
    join
    expect_true(!csr_addr_hold, "hold after an idle invalidation");
    expect_read(OFFSET_STATUS, 32'h4);

    // a command in the cycle of the pulse is ignored
    mshr_csr_busy = 1'b1;
    apb_write(OFFSET_CONTROL, 32'h1);
    pulses = 0;
    fork
      apb_write(OFFSET_CONTROL, 32'h1);
      begin
        cycle();
        mshr_csr_busy = 1'b0;
        repeat (4) begin
          #1;
          if (csr_tags_invalidate) pulses++;
          cycle();
        end
      end
    join
    expect_true(pulses == 1 && !csr_addr_hold, $sformatf(
                "%0d pulses for a command in the pulse cycle, hold %0b", pulses, csr_addr_hold));
  endtask

  // random traffic on every input, checked against the model every cycle
  function automatic int random_offset();
    int pick;
    pick = $urandom_range(99);
    if (pick < 8) return int'($urandom_range(4095));
    if (pick < 20) return OFFSET_CONTROL;
    if (pick < 35) return OFFSET_ERROR_STATUS;
    if (pick < 45) return OFFSET_ERROR;
    if (pick < 50) return OFFSET_IRQ_ENABLE;
    return 4 * int'($urandom_range(29));
  endfunction

  task automatic random_cycle(int error_percent, int busy_percent, bit start_transfers = 1'b1);
    // bus master, back to back or with idle cycles; pready seen now completes the transfer
    // at the end of this cycle
    case (bus_state)
      BUS_ACCESS: begin
        if (apb_pready) bus_state = BUS_DONE;
      end
      BUS_SETUP: begin
        apb_penable = 1'b1;
        bus_state   = BUS_ACCESS;
      end
      default: begin
        if (start_transfers && $urandom_range(2) == 0) begin
          apb_psel = 1'b1;
          apb_penable = 1'b0;
          apb_pwrite = 1'($urandom);
          apb_paddr = 12'(random_offset());
          apb_pwdata = $urandom_range(3) == 0 ? '1 : $urandom;
          bus_state = BUS_SETUP;
        end else begin
          apb_psel = 1'b0;
          apb_penable = 1'b0;
          bus_state = BUS_IDLE;
        end
      end
    endcase

    // unit events
    addr_csr_accept_valid = 1'($urandom);
    addr_csr_accept_op = lsu_op_e'($urandom_range(2));
    tags_csr_outcome = outcome_e'($urandom_range(int'(OUTCOME_STALL_QUEUE)));
    fill_csr_read_error = $urandom_range(99) < error_percent;
    fill_csr_error_line = line_t'({$urandom, $urandom});
    memq_csr_write_error = $urandom_range(99) < error_percent;
    fill_csr_protocol_error = $urandom_range(99) < error_percent;
    memq_csr_protocol_error = $urandom_range(99) < error_percent;
    coalesce_csr_illegal = $urandom_range(99) < error_percent;

    // busy flags change now and then
    if ($urandom_range(7) == 0) addr_csr_busy = $urandom_range(99) < busy_percent;
    if ($urandom_range(7) == 0) gather_csr_busy = $urandom_range(99) < busy_percent;
    if ($urandom_range(7) == 0) mshr_csr_busy = $urandom_range(99) < busy_percent;
    if ($urandom_range(7) == 0) fill_csr_busy = $urandom_range(99) < busy_percent;
    if ($urandom_range(7) == 0) memq_csr_busy = $urandom_range(99) < busy_percent;
    cycle();
  endtask

  task automatic test_random(int seed);
    void'($urandom(seed));
    apply_reset();
    seen_invalidations = 0;
    seen_records = 0;
    seen_several = 0;
    seen_clear_races = 0;
    seen_count_clears = 0;
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      random_cycle((index / 1000) % 2 == 0 ? 2 : 20, (index / 500) % 3 == 0 ? 10 : 40);
    end
    while (bus_state != BUS_IDLE) random_cycle(0, 0, 1'b0);
    $display("%s: %0d invalidations, %0d records, %0d cycles of several errors", test_name,
             seen_invalidations, seen_records, seen_several);
    $display("%s: %0d clears racing an error, %0d counter clears racing a count", test_name,
             seen_clear_races, seen_count_clears);
    expect_true(
        seen_invalidations >= 5 && seen_records >= 5 && seen_several >= 5 &&
                    seen_clear_races >= 1 && seen_count_clears >= 1,
        "the random run missed a case it must reach");
  endtask

  // reset in the middle of traffic, then a transfer in the first cycle after it
  task automatic test_reset_traffic();
    word_t data;
    bit    error;
    void'($urandom(91));
    apply_reset();
    repeat (400) random_cycle(10, 30);
    while (bus_state != BUS_IDLE) random_cycle(10, 30, 1'b0);

    // reset arrives while a transfer is in its access phase
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = 12'(OFFSET_ID);
    cycle();
    apb_penable = 1'b1;
    #2;
    rst_n = 1'b0;
    #1;
    expect_true(!apb_pready && apb_prdata == '0 && !apb_pslverr && !irq && !csr_addr_hold,
                "outputs not at their reset value during reset");
    clear_events();
    repeat (3) begin
      @(posedge clk);
      #1;
      expect_true(!apb_pready, "a transfer completed in reset");
    end

    // the held access phase completes normally in the first cycle after reset
    rst_n = 1'b1;
    cycle();
    expect_true(apb_pready && !apb_pslverr && apb_prdata == ID_GZLS,
                "transfer in the first cycle after reset did not complete");
    cycle();
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    expect_read(OFFSET_IRQ_ENABLE, 32'hF);
    expect_read(OFFSET_ERROR_STATUS, '0);
    expect_read(OFFSET_ERROR, '0);
    expect_read(OFFSET_LOADS, '0);
    expect_read(OFFSET_STALL_QUEUE, '0);

    // a setup phase in the first cycle after reset, and an error in it
    #2;
    rst_n = 1'b0;
    clear_inputs();
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    fork
      apb_transfer(OFFSET_IRQ_ENABLE, 1'b1, 32'h2, data, error);
      pulse_errors(1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 0);
    join
    expect_true(!error, "write in the first cycle after reset failed");
    expect_read(OFFSET_IRQ_ENABLE, 32'h2);
    expect_read(OFFSET_ERROR_STATUS, 32'h41);
    expect_read(OFFSET_ERROR, 32'h8);
    repeat (200) random_cycle(10, 30);
    while (bus_state != BUS_IDLE) random_cycle(10, 30, 1'b0);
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
    clear_inputs();
    repeat (2) cycle();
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
    rst_n = 1'b1;
    clear_inputs();
    model_reset();
    #1;
    rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", selected_test)) selected_test = "";

    if (wanted("identity")) begin
      begin_test("identity");
      test_identity();
      end_test();
    end
    if (wanted("unmapped")) begin
      begin_test("unmapped");
      test_unmapped();
      end_test();
    end
    if (wanted("errors")) begin
      begin_test("errors");
      test_errors();
      end_test();
    end
    if (wanted("counters")) begin
      begin_test("counters");
      test_counters();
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

  /* verilator lint_on UNUSEDPARAM */
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on SYNCASYNCNET */

endmodule
