package gzws_pkg;

  // build configuration, set per build by the file lists
`ifndef GZWS_NUM_WARPS
`define GZWS_NUM_WARPS 16
`endif
`ifndef GZWS_WARP_WIDTH
`define GZWS_WARP_WIDTH 64
`endif
`ifndef GZWS_NUM_LANES
`define GZWS_NUM_LANES 16
`endif
`ifndef GZWS_NUM_BANKS
`define GZWS_NUM_BANKS 4
`endif
`ifndef GZWS_NUM_COLLECTORS
`define GZWS_NUM_COLLECTORS 4
`endif
`ifndef GZWS_NUM_REGS
`define GZWS_NUM_REGS 64
`endif
`ifndef GZWS_STACK_DEPTH
`define GZWS_STACK_DEPTH 16
`endif
`ifndef GZWS_GROUP_SIZE
`define GZWS_GROUP_SIZE `GZWS_NUM_WARPS
`endif
`ifndef GZWS_VARIANT
`define GZWS_VARIANT 0
`endif
`ifndef GZWS_GROUP_WAIT_LIMIT
`define GZWS_GROUP_WAIT_LIMIT 64
`endif
`ifndef GZWS_CREDIT_WAIT_LIMIT
`define GZWS_CREDIT_WAIT_LIMIT 16
`endif

  typedef enum logic {
    VARIANT_R = 1'b0,
    VARIANT_C = 1'b1
  } variant_e;

  localparam int NUM_WARPS = `GZWS_NUM_WARPS;
  localparam int WARP_WIDTH = `GZWS_WARP_WIDTH;
  localparam int NUM_LANES = `GZWS_NUM_LANES;
  localparam int NUM_BANKS = `GZWS_NUM_BANKS;
  localparam int NUM_COLLECTORS = `GZWS_NUM_COLLECTORS;
  localparam int NUM_REGS = `GZWS_NUM_REGS;
  localparam int STACK_DEPTH = `GZWS_STACK_DEPTH;
  localparam int GROUP_SIZE = `GZWS_GROUP_SIZE;
  localparam variant_e VARIANT = variant_e'(`GZWS_VARIANT);

  // parameter values of the shipped builds
  typedef struct packed {
    int       num_warps;
    int       warp_width;
    int       num_lanes;
    int       num_banks;
    int       num_collectors;
    int       num_regs;
    int       stack_depth;
    int       group_size;
    variant_e variant;
    int       group_wait_limit;
    int       credit_wait_limit;
  } build_config_t;

  localparam build_config_t BUILD_R = '{
      num_warps: 16,
      warp_width: 64,
      num_lanes: 16,
      num_banks: 4,
      num_collectors: 4,
      num_regs: 64,
      stack_depth: 16,
      group_size: 16,
      variant: VARIANT_R,
      group_wait_limit: 64,
      credit_wait_limit: 16
  };

  localparam build_config_t BUILD_C = '{
      num_warps: 16,
      warp_width: 64,
      num_lanes: 16,
      num_banks: 4,
      num_collectors: 8,
      num_regs: 64,
      stack_depth: 16,
      group_size: 4,
      variant: VARIANT_C,
      group_wait_limit: 64,
      credit_wait_limit: 16
  };

  // fixed sizes
  localparam int PC_W = 32;
  localparam int DATA_W = 32;
  localparam int OPCODE_W = 8;
  localparam int NUM_SOURCES = 3;
  localparam int IBUF_DEPTH = 2;
  localparam int FORMER_QUEUE_DEPTH = 4;
  localparam int READ_WAIT_MAX = 3;
  localparam int GROUP_WAIT_LIMIT = `GZWS_GROUP_WAIT_LIMIT;
  localparam int ALU_CREDITS = 32;
  localparam int MUL_CREDITS = 32;
  localparam int SFU_CREDITS = 32;
  localparam int LSU_CREDITS = 128;
  localparam int CREDIT_WAIT_LIMIT = `GZWS_CREDIT_WAIT_LIMIT;
  localparam int LAUNCH_WAIT_LIMIT = 16;
  localparam int WRITE_SLOT_DEPTH = 4;
  localparam int RETIRE_DEPTH = 16;
  localparam logic [PC_W-1:0] PC_NONE = '1;

  // derived sizes
  localparam int ROWS = WARP_WIDTH / NUM_LANES;
  localparam int GROUPS = (NUM_WARPS + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int WARP_W = $clog2(NUM_WARPS);
  localparam int LANE_W = $clog2(NUM_LANES);
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int REG_W = $clog2(NUM_REGS);
  localparam int BANK_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;
  localparam int BANK_DEPTH = NUM_WARPS * ROWS * NUM_REGS / NUM_BANKS;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int COLL_W = (NUM_COLLECTORS > 1) ? $clog2(NUM_COLLECTORS) : 1;
  localparam int COUNT_W = $clog2(ROWS + 1);
  localparam int THREAD_COUNT_W = $clog2(WARP_WIDTH + 1);
  localparam int WG_SIZE_W = $clog2(NUM_WARPS + 1);
  localparam int DEPTH_W = $clog2(STACK_DEPTH + 1);
  localparam int STACK_RAM_DEPTH = NUM_WARPS * STACK_DEPTH;
  localparam int STACK_RAM_ADDR_W = $clog2(STACK_RAM_DEPTH);
  localparam int STACK_WORD_W = 2 * PC_W + WARP_WIDTH;
  localparam int OUTSTANDING_W = $clog2(FORMER_QUEUE_DEPTH * ROWS + LSU_CREDITS + 3 * ALU_CREDITS + 1);
  localparam int CSR_ADDR_W = 12;

  // unread sources exported for the WAR check: queue, working and output registers of the former
  localparam int FORMER_READS = (FORMER_QUEUE_DEPTH + 2) * NUM_SOURCES;
  localparam int OPERAND_READS = NUM_COLLECTORS * NUM_SOURCES;

  // execution units, in dispatch and writeback port order
  typedef enum logic [2:0] {
    UNIT_ALU  = 3'd0,
    UNIT_MUL  = 3'd1,
    UNIT_SFU  = 3'd2,
    UNIT_LSU  = 3'd3,
    UNIT_CTRL = 3'd4
  } unit_e;

  localparam int NUM_EXEC_UNITS = 4;
  localparam int EXEC_UNIT_W = 2;

  // control opcodes, all other values are illegal
  typedef enum logic [OPCODE_W-1:0] {
    CTRL_NOP  = 8'h00,
    CTRL_JMP  = 8'h01,
    CTRL_EXIT = 8'h02,
    CTRL_BAR  = 8'h03
  } ctrl_op_e;

  typedef enum logic [1:0] {
    FETCH_START    = 2'd0,
    FETCH_REDIRECT = 2'd1,
    FETCH_STOP     = 2'd2
  } fetch_cmd_e;

  typedef enum logic [1:0] {
    TRAP_NONE           = 2'd0,
    TRAP_STACK_OVERFLOW = 2'd1,
    TRAP_ILLEGAL        = 2'd2
  } trap_cause_e;

  // sticky protocol error bits, in CSR bit order
  typedef enum int {
    ERR_FETCH_NO_ENTRY     = 0,
    ERR_FETCH_DEAD_WARP    = 1,
    ERR_RECORD_IDLE_WARP   = 2,
    ERR_LAUNCH_BAD_HEADER  = 3,
    ERR_LAUNCH_GROUP_FULL  = 4,
    ERR_LAUNCH_BEAT_ORDER  = 5,
    ERR_LAUNCH_INTERLEAVED = 6
  } error_bit_e;

  localparam int NUM_ERRORS = 7;

  typedef logic [WARP_W-1:0] warp_t;
  typedef logic [REG_W-1:0] reg_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [PC_W-1:0] pc_t;
  typedef logic [DATA_W-1:0] data_t;
  typedef logic [WARP_WIDTH-1:0] mask_t;
  typedef logic [NUM_LANES-1:0] lanes_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [NUM_ERRORS-1:0] errors_t;
  typedef logic [NUM_LANES-1:0][ROW_W-1:0] lane_rows_t;
  typedef logic [NUM_LANES-1:0][DATA_W-1:0] lane_data_t;

  // decoded instruction
  typedef struct packed {
    pc_t pc;
    unit_e unit;
    logic [OPCODE_W-1:0] opcode;
    logic [NUM_SOURCES-1:0] src_valid;
    reg_t [NUM_SOURCES-1:0] src_reg;
    logic dst_valid;
    reg_t dst_reg;
    data_t imm;
    logic branch;
    pc_t target;
    pc_t rpc;
  } instr_t;

  // fetch interface
  typedef struct packed {
    warp_t warp;
    instr_t instr;
  } fetch_instr_t;

  typedef struct packed {
    warp_t warp;
    fetch_cmd_e cmd;
    pc_t pc;
  } fetch_ctrl_t;

  // launch interface
  typedef struct packed {
    pc_t pc;
    logic [THREAD_COUNT_W-1:0] thread_count;
    warp_t workgroup;
    logic [WG_SIZE_W-1:0] workgroup_size;
  } launch_header_t;

  typedef struct packed {
    reg_t register_index;
    row_t row;
    lane_data_t data;
  } launch_regs_t;

  typedef struct packed {
    logic header;
    logic last;
    launch_header_t header_fields;
    launch_regs_t register_fields;
  } launch_beat_t;

  // dispatch and writeback interface
  typedef struct packed {
    warp_t warp;
    reg_t dst_reg;
    logic dst_valid;
    logic branch;
  } tag_t;

  typedef struct packed {
    logic [OPCODE_W-1:0] opcode;
    data_t imm;
    pc_t pc;
    tag_t tag;
    lanes_t lane_valid;
    lane_rows_t lane_row;
    lane_data_t [NUM_SOURCES-1:0] operand;
  } dispatch_t;

  typedef struct packed {
    tag_t tag;
    lanes_t lane_valid;
    lane_rows_t lane_row;
    lane_data_t data;
    logic write;
    lanes_t taken;
  } writeback_t;

  typedef struct packed {
    warp_t warp;
    warp_t workgroup;
    logic trapped;
  } done_t;

  // internal records
  typedef struct packed {
    warp_t warp;
    instr_t instr;
    mask_t mask;
    count_t count;
  } issue_t;

  typedef struct packed {
    warp_t warp;
    pc_t pc;
    mask_t mask;
    warp_t workgroup;
    logic [WG_SIZE_W-1:0] workgroup_size;
  } warp_start_t;

  typedef struct packed {
    warp_t warp;
    reg_t register_index;
    row_t row;
    lane_data_t data;
  } launch_write_t;

  typedef struct packed {
    warp_t warp;
    unit_e unit;
    logic [OPCODE_W-1:0] opcode;
    data_t imm;
    pc_t pc;
    tag_t tag;
    logic [NUM_SOURCES-1:0] src_valid;
    reg_t [NUM_SOURCES-1:0] src_reg;
    lanes_t lane_valid;
    lane_rows_t lane_row;
  } subwarp_t;

  typedef struct packed {
    logic valid;
    warp_t warp;
    reg_t register_index;
  } source_read_t;

  typedef struct packed {
    warp_t warp;
    reg_t register_index;
    logic write;
  } release_t;

  typedef struct packed {
    warp_t warp;
    lanes_t lane_valid;
    lane_rows_t lane_row;
    lanes_t taken;
  } branch_record_t;

  typedef struct packed {
    trap_cause_e cause;
    warp_t warp;
    pc_t pc;
  } trap_t;

  function automatic logic is_exec_unit(unit_e unit);
    return unit inside {UNIT_ALU, UNIT_MUL, UNIT_SFU, UNIT_LSU};
  endfunction

  function automatic int unit_credits(int unit);
    case (unit)
      0: return ALU_CREDITS;
      1: return MUL_CREDITS;
      2: return SFU_CREDITS;
      default: return LSU_CREDITS;
    endcase
  endfunction

endpackage
