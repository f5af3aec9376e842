module gzws_lsu_csr
  import gzws_pkg::*;
  import gzws_lsu_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_REGS,
    parameter int L1_SETS,
    parameter int L1_WAYS,
    parameter int NUM_MSHRS,
    parameter int MSHR_TARGETS,
    parameter int NUM_SLOTS,
    parameter int MEM_QUEUE_DEPTH,
    `include "gzws_types.svh"
    ,
    `include "gzws_lsu_types.svh"
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      apb_psel,
    input  logic                      apb_penable,
    input  logic                      apb_pwrite,
    input  logic     [CSR_ADDR_W-1:0] apb_paddr,
    // every writable field sits in the low bits, counters clear on any value
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [          31:0] apb_pwdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [          31:0] apb_prdata,
    output logic                      apb_pready,
    output logic                      apb_pslverr,
    output logic                      irq,
    input  logic                      addr_csr_accept_valid,
    input  lsu_op_e                   addr_csr_accept_op,
    input  logic                      addr_csr_busy,
    input  logic                      coalesce_csr_illegal,
    input  outcome_e                  tags_csr_outcome,
    input  logic                      fill_csr_read_error,
    input  line_t                     fill_csr_error_line,
    input  logic                      fill_csr_protocol_error,
    input  logic                      fill_csr_busy,
    input  logic                      memq_csr_write_error,
    input  logic                      memq_csr_protocol_error,
    input  logic                      memq_csr_busy,
    input  logic                      mshr_csr_busy,
    input  logic                      gather_csr_busy,
    output logic                      csr_addr_hold,
    output logic                      csr_tags_invalidate
);

  typedef logic [31:0] word_t;

  // register offsets
  localparam logic [CSR_ADDR_W-1:0] ADDR_ID = 'h000;
  localparam logic [CSR_ADDR_W-1:0] ADDR_VERSION = 'h004;
  localparam logic [CSR_ADDR_W-1:0] ADDR_CONFIG0 = 'h008;
  localparam logic [CSR_ADDR_W-1:0] ADDR_CONFIG1 = 'h00C;
  localparam logic [CSR_ADDR_W-1:0] ADDR_CONTROL = 'h010;
  localparam logic [CSR_ADDR_W-1:0] ADDR_STATUS = 'h014;
  localparam logic [CSR_ADDR_W-1:0] ADDR_ERROR_STATUS = 'h020;
  localparam logic [CSR_ADDR_W-1:0] ADDR_ERROR_ADDRESS = 'h024;
  localparam logic [CSR_ADDR_W-1:0] ADDR_ERROR = 'h030;
  localparam logic [CSR_ADDR_W-1:0] ADDR_IRQ_ENABLE = 'h034;
  localparam logic [CSR_ADDR_W-1:0] ADDR_COUNTERS = 'h040;

  // constant values
  localparam word_t ID_VALUE = 32'h475A_4C53;
  localparam word_t VERSION_VALUE = 32'h0001_0000;
  localparam word_t CONFIG0_VALUE = {8'(MSHR_TARGETS), 8'(NUM_MSHRS), 8'(L1_WAYS), 8'(L1_SETS)};
  localparam word_t CONFIG1_VALUE = {
    8'(NUM_WARPS), 8'(NUM_LANES), 8'(MEM_QUEUE_DEPTH), 8'(NUM_SLOTS)
  };
  localparam error_bits_t IRQ_ENABLE_RESET = '1;

  // field positions
  localparam int CONTROL_INVALIDATE = 0;
  localparam int STATUS_BUSY = 0;
  localparam int STATUS_INVALIDATING = 1;
  localparam int STATUS_DRAINED = 2;
  localparam int ERROR_STATUS_VALID = 0;
  localparam int ERROR_STATUS_OVERFLOW = 1;

  // counters, in register order from ADDR_COUNTERS
  typedef enum int {
    COUNTER_LOADS            = 0,
    COUNTER_STORES           = 1,
    COUNTER_ACCESSES         = 2,
    COUNTER_HITS             = 3,
    COUNTER_MERGES           = 4,
    COUNTER_MISSES           = 5,
    COUNTER_STALL_INSTALL    = 6,
    COUNTER_STALL_FILL       = 7,
    COUNTER_STALL_NO_INSTALL = 8,
    COUNTER_STALL_TARGETS    = 9,
    COUNTER_STALL_MSHRS      = 10,
    COUNTER_STALL_WAYS       = 11,
    COUNTER_STALL_QUEUE      = 12
  } counter_e;

  localparam int NUM_COUNTERS = 13;

  // error events, in cause order
  localparam int NUM_ERROR_EVENTS = 5;

  // bus state
  logic                                apb_pready_q;
  word_t                               apb_prdata_q;
  logic                                apb_pslverr_q;

  // register state
  logic                                invalidating_q;
  logic                                invalidate_armed_q;
  logic                                error_valid_q;
  logic                                error_overflow_q;
  error_cause_e                        error_cause_q;
  line_t                               error_line_q;
  error_bits_t                         error_q;
  error_bits_t                         irq_enable_q;
  outcome_e                            outcome_q;
  word_t        [    NUM_COUNTERS-1:0] counter_q;
  logic                                irq_q;

  // access decode
  logic                                access;
  logic                                write;
  logic                                mapped;
  word_t                               read_data;
  logic                                write_control;
  logic                                write_error_status;
  logic                                write_error;
  logic                                write_irq_enable;
  logic         [    NUM_COUNTERS-1:0] counter_selected;

  // status and invalidation
  logic                                status_busy;
  logic                                status_drained;
  logic                                units_idle;
  logic                                invalidate_start;

  // error record
  logic         [NUM_ERROR_EVENTS-1:0] error_events;
  logic                                error_any;
  logic                                error_several;
  error_cause_e                        error_cause;
  error_bits_t                         error_set;
  logic                                error_valid_kept;
  logic                                error_record;
  logic                                error_clear;
  logic                                error_overflow_set;
  logic                                error_overflow_clear;

  // counter events
  logic         [    NUM_COUNTERS-1:0] counter_event;

  // Only the first cycle of the access phase acts, and pready follows a cycle later, so
  // every transfer has one wait state.
  assign access = apb_psel && apb_penable && !apb_pready_q;
  assign write  = access && apb_pwrite;

  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter_decode
    assign counter_selected[index] = apb_paddr == ADDR_COUNTERS + CSR_ADDR_W'(4 * index);
  end

  // status
  assign status_busy = addr_csr_busy || gather_csr_busy;
  assign status_drained = !status_busy && !mshr_csr_busy && !fill_csr_busy && !memq_csr_busy;

  // read mux
  always_comb begin
    mapped    = 1'b1;
    read_data = '0;
    unique case (apb_paddr)
      ADDR_ID:            read_data = ID_VALUE;
      ADDR_VERSION:       read_data = VERSION_VALUE;
      ADDR_CONFIG0:       read_data = CONFIG0_VALUE;
      ADDR_CONFIG1:       read_data = CONFIG1_VALUE;
      ADDR_CONTROL:       read_data = '0;
      ADDR_STATUS: begin
        read_data[STATUS_BUSY]         = status_busy;
        read_data[STATUS_INVALIDATING] = invalidating_q;
        read_data[STATUS_DRAINED]      = status_drained;
      end
      ADDR_ERROR_STATUS:  read_data = {25'b0, error_cause_q, 2'b0, error_overflow_q, error_valid_q};
      ADDR_ERROR_ADDRESS: read_data = {error_line_q, (DATA_W - LINE_W)'(0)};
      ADDR_ERROR:         read_data = 32'(error_q);
      ADDR_IRQ_ENABLE:    read_data = 32'(irq_enable_q);
      default: begin
        mapped = counter_selected != '0;
        for (int index = 0; index < NUM_COUNTERS; index++) begin
          if (counter_selected[index]) read_data = counter_q[index];
        end
      end
    endcase
  end

  assign write_control = write && apb_paddr == ADDR_CONTROL;
  assign write_error_status = write && apb_paddr == ADDR_ERROR_STATUS;
  assign write_error = write && apb_paddr == ADDR_ERROR;
  assign write_irq_enable = write && apb_paddr == ADDR_IRQ_ENABLE;

  // bus response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_pready_q  <= 1'b0;
      apb_prdata_q  <= '0;
      apb_pslverr_q <= 1'b0;
    end else begin
      apb_pready_q <= access;
      if (access) begin
        apb_prdata_q  <= apb_pwrite ? '0 : read_data;
        apb_pslverr_q <= !mapped;
      end
    end
  end

  // invalidation
  assign units_idle = !addr_csr_busy && !gather_csr_busy && !mshr_csr_busy && !fill_csr_busy;
  assign invalidate_start = write_control && apb_pwdata[CONTROL_INVALIDATE] && !invalidating_q;
  assign csr_tags_invalidate = invalidate_armed_q && units_idle;
  assign csr_addr_hold = invalidating_q;

  // A sub-warp taken in the first cycle of the hold is not yet seen as busy, so the clear
  // waits for the second cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      invalidating_q     <= 1'b0;
      invalidate_armed_q <= 1'b0;
    end else begin
      if (invalidate_start || csr_tags_invalidate) begin
        invalidating_q <= invalidate_start;
      end
      invalidate_armed_q <= invalidating_q && !csr_tags_invalidate;
    end
  end

  // error events
  assign error_events = {
    coalesce_csr_illegal,
    memq_csr_protocol_error,
    fill_csr_protocol_error,
    memq_csr_write_error,
    fill_csr_read_error
  };
  assign error_any = error_events != '0;
  assign error_several = (error_events & (error_events - 1'b1)) != '0;

  always_comb begin
    error_set = '0;
    error_set[ERROR_READ] = fill_csr_read_error;
    error_set[ERROR_WRITE] = memq_csr_write_error;
    error_set[ERROR_PROTOCOL] = fill_csr_protocol_error || memq_csr_protocol_error;
    error_set[ERROR_OPCODE] = coalesce_csr_illegal;
  end

  always_comb begin
    if (fill_csr_read_error) begin
      error_cause = CAUSE_READ;
    end else if (memq_csr_write_error) begin
      error_cause = CAUSE_WRITE;
    end else if (fill_csr_protocol_error || memq_csr_protocol_error) begin
      error_cause = CAUSE_PROTOCOL;
    end else if (coalesce_csr_illegal) begin
      error_cause = CAUSE_OPCODE;
    end else begin
      error_cause = CAUSE_NONE;
    end
  end

  // error record, a clear of VALID in the cycle of an error is applied first
  assign error_valid_kept = error_valid_q &&
      !(write_error_status && apb_pwdata[ERROR_STATUS_VALID]);
  assign error_record = error_any && !error_valid_kept;
  assign error_clear = error_valid_q && !error_valid_kept;
  assign error_overflow_set = (error_any && error_valid_kept) || error_several;
  assign error_overflow_clear = write_error_status && apb_pwdata[ERROR_STATUS_OVERFLOW];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid_q <= 1'b0;
      error_cause_q <= CAUSE_NONE;
      error_line_q  <= '0;
    end else if (error_record || error_clear) begin
      error_valid_q <= error_record;
      error_cause_q <= error_record ? error_cause : CAUSE_NONE;
      error_line_q  <= error_record && fill_csr_read_error ? fill_csr_error_line : '0;
    end
  end

  // set wins over a clear in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_overflow_q <= 1'b0;
    end else if (error_overflow_set || error_overflow_clear) begin
      error_overflow_q <= error_overflow_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
    end else if (error_set != '0 || write_error) begin
      error_q <= (error_q & ~(write_error ? error_bits_t'(apb_pwdata) : '0)) | error_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= IRQ_ENABLE_RESET;
    end else if (write_irq_enable) begin
      irq_enable_q <= error_bits_t'(apb_pwdata);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= (error_q & irq_enable_q) != '0;
    end
  end

  // The tag outcome is registered before it is decoded, because it leaves the longest
  // path of the unit and would otherwise also drive the enables of eleven counters.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outcome_q <= OUTCOME_IDLE;
    end else begin
      outcome_q <= tags_csr_outcome;
    end
  end

  // counter events
  always_comb begin
    counter_event = '0;
    counter_event[COUNTER_LOADS] = addr_csr_accept_valid && addr_csr_accept_op == OP_LOAD;
    counter_event[COUNTER_STORES] = addr_csr_accept_valid && addr_csr_accept_op == OP_STORE;
    counter_event[COUNTER_ACCESSES] = outcome_q != OUTCOME_IDLE && !is_stall(outcome_q);
    counter_event[COUNTER_HITS] = outcome_q == OUTCOME_LOAD_HIT || outcome_q == OUTCOME_STORE_HIT;
    counter_event[COUNTER_MERGES] = outcome_q == OUTCOME_LOAD_MERGE;
    counter_event[COUNTER_MISSES] = outcome_q == OUTCOME_LOAD_MISS;
    for (int cause = 0; cause < NUM_STALL_CAUSES; cause++) begin
      counter_event[COUNTER_STALL_INSTALL+cause] =
          int'(outcome_q) == int'(OUTCOME_STALL_INSTALL) + cause;
    end
  end

  // counters, a write clears and wins over a count in the same cycle
  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter
    logic write_counter;

    assign write_counter = write && counter_selected[index];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_q[index] <= '0;
      end else if (write_counter || counter_event[index]) begin
        counter_q[index] <= write_counter ? '0 : counter_q[index] + 1'b1;
      end
    end
  end

  assign apb_prdata = apb_prdata_q;
  assign apb_pready = apb_pready_q;
  assign apb_pslverr = apb_pslverr_q;
  assign irq = irq_q;

endmodule
