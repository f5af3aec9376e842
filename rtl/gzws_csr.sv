module gzws_csr
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_BANKS,
    parameter int NUM_COLLECTORS,
    parameter int NUM_REGS,
    parameter int STACK_DEPTH,
    parameter int GROUP_SIZE,
    parameter variant_e VARIANT,
    `include "gzws_types.svh"
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     apb_psel,
    input  logic                     apb_penable,
    input  logic                     apb_pwrite,
    input  logic    [CSR_ADDR_W-1:0] apb_paddr,
    // every writable field sits in the low bits, counters clear on any value
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [          31:0] apb_pwdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    [          31:0] apb_prdata,
    output logic                     apb_pready,
    output logic                     apb_pslverr,
    output logic                     irq,
    input  errors_t                  launch_csr_error,
    input  errors_t                  ibuf_csr_error,
    input  errors_t                  writeback_csr_error,
    input  logic                     reconv_csr_trap_valid,
    input  trap_t                    reconv_csr_trap,
    input  logic    [ NUM_WARPS-1:0] reconv_warp_live,
    input  logic                     former_csr_subwarp,
    input  logic                     sched_csr_idle
);

  typedef logic [31:0] word_t;

  // register offsets
  localparam logic [CSR_ADDR_W-1:0] ADDR_ID = 'h000;
  localparam logic [CSR_ADDR_W-1:0] ADDR_VERSION = 'h004;
  localparam logic [CSR_ADDR_W-1:0] ADDR_CONFIG0 = 'h008;
  localparam logic [CSR_ADDR_W-1:0] ADDR_CONFIG1 = 'h00C;
  localparam logic [CSR_ADDR_W-1:0] ADDR_WARP_LIVE = 'h010;
  localparam logic [CSR_ADDR_W-1:0] ADDR_TRAP_STATUS = 'h020;
  localparam logic [CSR_ADDR_W-1:0] ADDR_TRAP_WARP = 'h024;
  localparam logic [CSR_ADDR_W-1:0] ADDR_TRAP_PC = 'h028;
  localparam logic [CSR_ADDR_W-1:0] ADDR_ERROR = 'h030;
  localparam logic [CSR_ADDR_W-1:0] ADDR_IRQ_ENABLE = 'h034;
  localparam logic [CSR_ADDR_W-1:0] ADDR_SUBWARPS = 'h040;
  localparam logic [CSR_ADDR_W-1:0] ADDR_IDLE_CYCLES = 'h044;

  // constant values
  localparam word_t ID_VALUE = 32'h475A_5753;
  localparam word_t VERSION_VALUE = 32'h0001_0000;
  localparam word_t CONFIG0_VALUE = {8'(NUM_BANKS), 8'(NUM_LANES), 8'(WARP_WIDTH), 8'(NUM_WARPS)};
  localparam word_t CONFIG1_VALUE = {
    1'(VARIANT), 7'(GROUP_SIZE), 8'(STACK_DEPTH), 8'(NUM_REGS), 8'(NUM_COLLECTORS)
  };

  localparam int IRQ_TRAP = 0;
  localparam int IRQ_ERROR = 1;

  // bus state
  logic              apb_pready_q;
  word_t             apb_prdata_q;
  logic              apb_pslverr_q;

  // register state
  logic              trap_valid_q;
  logic              trap_overflow_q;
  trap_cause_e       trap_cause_q;
  warp_t             trap_warp_q;
  pc_t               trap_pc_q;
  errors_t           error_q;
  logic        [1:0] irq_enable_q;
  word_t             subwarps_q;
  word_t             idle_cycles_q;
  logic              irq_q;

  // access decode
  logic              access;
  logic              write;
  logic              mapped;
  word_t             read_data;
  logic              write_trap_status;
  logic              write_error;
  logic              write_irq_enable;
  logic              write_subwarps;
  logic              write_idle_cycles;
  logic              trap_valid_kept;
  logic              trap_record;
  logic              trap_clear;
  logic              trap_overflow_set;
  logic              trap_overflow_clear;
  errors_t           error_set;

  // The access phase is acted on once, in its first cycle. The bus sees pready in the
  // cycle after, so every transfer has exactly one wait state.
  assign access = apb_psel && apb_penable && !apb_pready_q;
  assign write  = access && apb_pwrite;

  // read mux
  always_comb begin
    mapped    = 1'b1;
    read_data = '0;
    unique case (apb_paddr)
      ADDR_ID:          read_data = ID_VALUE;
      ADDR_VERSION:     read_data = VERSION_VALUE;
      ADDR_CONFIG0:     read_data = CONFIG0_VALUE;
      ADDR_CONFIG1:     read_data = CONFIG1_VALUE;
      ADDR_WARP_LIVE:   read_data = 32'(reconv_warp_live);
      ADDR_TRAP_STATUS: read_data = {26'b0, trap_cause_q, 2'b0, trap_overflow_q, trap_valid_q};
      ADDR_TRAP_WARP:   read_data = 32'(trap_warp_q);
      ADDR_TRAP_PC:     read_data = 32'(trap_pc_q);
      ADDR_ERROR:       read_data = 32'(error_q);
      ADDR_IRQ_ENABLE:  read_data = 32'(irq_enable_q);
      ADDR_SUBWARPS:    read_data = subwarps_q;
      ADDR_IDLE_CYCLES: read_data = idle_cycles_q;
      default:          mapped = 1'b0;
    endcase
  end

  assign write_trap_status = write && apb_paddr == ADDR_TRAP_STATUS;
  assign write_error = write && apb_paddr == ADDR_ERROR;
  assign write_irq_enable = write && apb_paddr == ADDR_IRQ_ENABLE;
  assign write_subwarps = write && apb_paddr == ADDR_SUBWARPS;
  assign write_idle_cycles = write && apb_paddr == ADDR_IDLE_CYCLES;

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

  // A clear of VALID in the cycle a trap arrives is applied first, so the new trap is
  // recorded rather than counted as an overflow.
  assign trap_valid_kept = trap_valid_q && !(write_trap_status && apb_pwdata[0]);
  assign trap_record = reconv_csr_trap_valid && !trap_valid_kept;
  assign trap_clear = trap_valid_q && !trap_valid_kept;
  assign trap_overflow_set = reconv_csr_trap_valid && trap_valid_kept;
  assign trap_overflow_clear = write_trap_status && apb_pwdata[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trap_valid_q <= 1'b0;
      trap_cause_q <= TRAP_NONE;
      trap_warp_q  <= '0;
      trap_pc_q    <= '0;
    end else if (trap_record || trap_clear) begin
      trap_valid_q <= trap_record;
      trap_cause_q <= trap_record ? reconv_csr_trap.cause : TRAP_NONE;
      trap_warp_q  <= trap_record ? reconv_csr_trap.warp : '0;
      trap_pc_q    <= trap_record ? reconv_csr_trap.pc : '0;
    end
  end

  // set wins over a clear in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trap_overflow_q <= 1'b0;
    end else if (trap_overflow_set || trap_overflow_clear) begin
      trap_overflow_q <= trap_overflow_set;
    end
  end

  assign error_set = launch_csr_error | ibuf_csr_error | writeback_csr_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
    end else if (error_set != '0 || write_error) begin
      error_q <= (error_q & ~(write_error ? errors_t'(apb_pwdata) : '0)) | error_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= 2'b11;
    end else if (write_irq_enable) begin
      irq_enable_q <= apb_pwdata[1:0];
    end
  end

  // counters, a write clears and wins over a count in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      subwarps_q <= '0;
    end else if (write_subwarps || former_csr_subwarp) begin
      subwarps_q <= write_subwarps ? '0 : subwarps_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_cycles_q <= '0;
    end else if (write_idle_cycles || sched_csr_idle) begin
      idle_cycles_q <= write_idle_cycles ? '0 : idle_cycles_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= (trap_valid_q && irq_enable_q[IRQ_TRAP]) ||
          (error_q != '0 && irq_enable_q[IRQ_ERROR]);
    end
  end

  assign apb_prdata = apb_prdata_q;
  assign apb_pready = apb_pready_q;
  assign apb_pslverr = apb_pslverr_q;
  assign irq = irq_q;

endmodule
