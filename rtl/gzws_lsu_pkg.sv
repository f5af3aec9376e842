package gzws_lsu_pkg;

  // opcodes of the load-store unit
  localparam logic [gzws_pkg::OPCODE_W-1:0] OPCODE_LW = 8'h00;
  localparam logic [gzws_pkg::OPCODE_W-1:0] OPCODE_SW = 8'h01;

  // writes sent to memory and not yet acknowledged
  localparam int WRITES_OUTSTANDING_MAX = 255;

  typedef enum logic [1:0] {
    OP_LOAD    = 2'd0,
    OP_STORE   = 2'd1,
    OP_ILLEGAL = 2'd2
  } lsu_op_e;

  typedef enum logic [1:0] {
    WAY_INVALID = 2'd0,
    WAY_PENDING = 2'd1,
    WAY_VALID   = 2'd2
  } way_state_e;

  typedef enum logic [1:0] {
    MSHR_FREE    = 2'd0,
    MSHR_WAITING = 2'd1,
    MSHR_SERVING = 2'd2
  } mshr_state_e;

  // outcome of the tag stage in one cycle; a stalled cycle names its first cause in this order
  typedef enum logic [3:0] {
    OUTCOME_IDLE             = 4'd0,
    OUTCOME_LOAD_HIT         = 4'd1,
    OUTCOME_LOAD_MERGE       = 4'd2,
    OUTCOME_LOAD_MISS        = 4'd3,
    OUTCOME_STORE_HIT        = 4'd4,
    OUTCOME_STORE_MISS       = 4'd5,
    OUTCOME_STORE_PENDING    = 4'd6,
    OUTCOME_STALL_INSTALL    = 4'd7,
    OUTCOME_STALL_FILL       = 4'd8,
    OUTCOME_STALL_NO_INSTALL = 4'd9,
    OUTCOME_STALL_TARGETS    = 4'd10,
    OUTCOME_STALL_MSHRS      = 4'd11,
    OUTCOME_STALL_WAYS       = 4'd12,
    OUTCOME_STALL_QUEUE      = 4'd13
  } outcome_e;

  localparam int NUM_STALL_CAUSES = 7;

  typedef enum logic [2:0] {
    CAUSE_NONE     = 3'd0,
    CAUSE_READ     = 3'd1,
    CAUSE_WRITE    = 3'd2,
    CAUSE_PROTOCOL = 3'd3,
    CAUSE_OPCODE   = 3'd4
  } error_cause_e;

  // sticky error bits, in register bit order
  typedef enum int {
    ERROR_READ     = 0,
    ERROR_WRITE    = 1,
    ERROR_PROTOCOL = 2,
    ERROR_OPCODE   = 3
  } error_bit_e;

  localparam int NUM_ERROR_BITS = 4;

  typedef logic [NUM_ERROR_BITS-1:0] error_bits_t;

  function automatic lsu_op_e op_of(logic [gzws_pkg::OPCODE_W-1:0] opcode);
    case (opcode)
      OPCODE_LW: return OP_LOAD;
      OPCODE_SW: return OP_STORE;
      default:   return OP_ILLEGAL;
    endcase
  endfunction

  function automatic logic is_stall(outcome_e outcome);
    return outcome >= OUTCOME_STALL_INSTALL;
  endfunction

endpackage
