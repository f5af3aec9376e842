package gzws_pkg;

  typedef enum logic {
    VARIANT_R = 1'b0,
    VARIANT_C = 1'b1
  } variant_e;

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
  localparam int ALU_CREDITS = 32;
  localparam int MUL_CREDITS = 32;
  localparam int SFU_CREDITS = 32;
  localparam int LSU_CREDITS = 128;
  localparam int LAUNCH_WAIT_LIMIT = 16;
  localparam int WRITE_SLOT_DEPTH = 4;
  localparam int RETIRE_DEPTH = 16;
  localparam int CSR_ADDR_W = 12;
  localparam logic [PC_W-1:0] PC_NONE = '1;

  // unread sources exported for the WAR check: queue, working and output registers of the former
  localparam int FORMER_READS = (FORMER_QUEUE_DEPTH + 2) * NUM_SOURCES;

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

  typedef logic [PC_W-1:0] pc_t;
  typedef logic [DATA_W-1:0] data_t;
  typedef logic [NUM_ERRORS-1:0] errors_t;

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
