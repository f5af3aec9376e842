package gzws_reconv_tb_pkg;
  import gzws_pkg::*;

  // the unit testbench runs at the sizes of build R
  localparam int NUM_WARPS = BUILD_R.num_warps;
  localparam int WARP_WIDTH = BUILD_R.warp_width;
  localparam int NUM_LANES = BUILD_R.num_lanes;
  localparam int NUM_REGS = BUILD_R.num_regs;
  localparam int STACK_DEPTH = BUILD_R.stack_depth;
  localparam variant_e VARIANT = BUILD_R.variant;
  localparam int ROW_COUNT = WARP_WIDTH / NUM_LANES;

  typedef logic [WARP_WIDTH-1:0] mask_t;
  typedef logic [$clog2(NUM_REGS)-1:0] reg_t;

  // laid out as instr_t of gzws_types.svh
  typedef struct packed {
    pc_t                    pc;
    unit_e                  unit;
    logic [OPCODE_W-1:0]    opcode;
    logic [NUM_SOURCES-1:0] src_valid;
    reg_t [NUM_SOURCES-1:0] src_reg;
    logic                   dst_valid;
    reg_t                   dst_reg;
    data_t                  imm;
    logic                   branch;
    pc_t                    target;
    pc_t                    rpc;
  } instr_t;

  // branch conditions, carried in the opcode and immediate of an ALU branch
  typedef enum logic [OPCODE_W-1:0] {
    COND_NEVER       = 8'd0,
    COND_ALWAYS      = 8'd1,
    COND_BELOW       = 8'd2,
    COND_AT_OR_ABOVE = 8'd3,
    COND_LOOP        = 8'd4,
    COND_HASH        = 8'd5,
    COND_ONCE        = 8'd6
  } condition_e;

  typedef struct {
    pc_t   pc;
    pc_t   rpc;
    mask_t mask;
  } entry_t;

  typedef struct {
    pc_t   pc;
    mask_t mask;
  } issue_record_t;

  typedef struct {
    fetch_cmd_e cmd;
    pc_t        pc;
    bit         optional;
    int         issue_index;
  } ctrl_record_t;

  // program memory shared by every warp
  instr_t code[pc_t];
  pc_t emit_pc;

  function automatic instr_t fetch_code(pc_t pc);
    instr_t instr;
    if (code.exists(pc)) begin
      return code[pc];
    end
    instr = '0;
    instr.pc = pc;
    instr.unit = UNIT_CTRL;
    instr.opcode = CTRL_NOP;
    return instr;
  endfunction

  function automatic int unsigned mix(int unsigned value);
    value = value ^ (value >> 16);
    value = value * 32'h7feb352d;
    value = value ^ (value >> 15);
    value = value * 32'h846ca68b;
    value = value ^ (value >> 16);
    return value;
  endfunction

  function automatic bit branch_condition(instr_t instr, int warp, int thread, int iteration);
    int trip;
    unique case (instr.opcode)
      COND_NEVER: return 1'b0;
      COND_ALWAYS: return 1'b1;
      COND_BELOW: return thread < int'(instr.imm);
      COND_AT_OR_ABOVE: return thread >= int'(instr.imm);
      COND_LOOP: begin
        trip = thread % int'(instr.imm) + 1;
        return (iteration % trip) < trip - 1;
      end
      COND_ONCE: return iteration == 0;
      default: return mix(instr.imm ^ (warp << 24) ^ (thread << 12) ^ iteration) % 2 == 1;
    endcase
  endfunction

  function automatic int expected_count(mask_t mask);
    int rows;
    int fullest;
    int column;
    rows = 0;
    fullest = 0;
    for (int row = 0; row < ROW_COUNT; row++) begin
      if (mask[row*NUM_LANES+:NUM_LANES] != '0) begin
        rows++;
      end
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      column = 0;
      for (int row = 0; row < ROW_COUNT; row++) begin
        if (mask[row*NUM_LANES+lane]) begin
          column++;
        end
      end
      fullest = (column > fullest) ? column : fullest;
    end
    return (VARIANT == VARIANT_R) ? rows : fullest;
  endfunction

  // program builder
  function automatic pc_t emit(unit_e unit, logic [OPCODE_W-1:0] opcode, data_t imm, logic branch,
                               pc_t target, pc_t rpc);
    instr_t instr;
    instr = '0;
    instr.pc = emit_pc;
    instr.unit = unit;
    instr.opcode = opcode;
    instr.imm = imm;
    instr.branch = branch;
    instr.target = target;
    instr.rpc = rpc;
    instr.dst_valid = !branch && unit != UNIT_CTRL;
    code[emit_pc] = instr;
    emit_pc++;
    return instr.pc;
  endfunction

  function automatic void emit_op(unit_e unit = UNIT_ALU);
    void'(emit(unit, 8'h10, '0, 1'b0, '0, '0));
  endfunction

  function automatic pc_t emit_branch(condition_e condition, int imm);
    return emit(UNIT_ALU, condition, data_t'(imm), 1'b1, '0, '0);
  endfunction

  function automatic pc_t emit_ctrl(ctrl_op_e op, pc_t target = '0);
    return emit(UNIT_CTRL, op, '0, 1'b0, target, '0);
  endfunction

  function automatic void patch(pc_t pc, pc_t target, pc_t rpc);
    code[pc].target = target;
    code[pc].rpc = rpc;
  endfunction

  // behavioral stack, run ahead of the design on the same program
  class warp_model;
    int            warp;
    entry_t        stack     [   $];
    mask_t         exited;
    int            iterations[pc_t][int];
    issue_record_t trace     [   $];
    ctrl_record_t  ctrl      [   $];
    bit            trapped;
    trap_cause_e   cause;
    pc_t           trap_pc;
    bit            finished;

    function new(int warp_index);
      warp = warp_index;
    endfunction

    function void dump();
      foreach (ctrl[index]) begin
        $display("  expected ctrl %s %0d optional %0d", ctrl[index].cmd.name(), ctrl[index].pc,
                 ctrl[index].optional);
      end
    endfunction

    function void push_ctrl(fetch_cmd_e cmd, pc_t pc, bit optional);
      ctrl_record_t record;
      record.cmd = cmd;
      record.pc = pc;
      record.optional = optional;
      record.issue_index = trace.size();
      ctrl.push_back(record);
    endfunction

    function void trap(trap_cause_e trap_cause, pc_t pc);
      trapped = 1'b1;
      cause   = trap_cause;
      trap_pc = pc;
      push_ctrl(FETCH_STOP, '0, 1'b0);
    endfunction

    // after an exit the head may or may not hold the next instruction yet
    function void pop_entry(ref pc_t stream, input bit head_known);
      entry_t top;
      void'(stack.pop_back());
      top = stack[$];
      if ((top.mask & ~exited) == '0) begin
        return;
      end
      if (top.pc != stream) begin
        push_ctrl(FETCH_REDIRECT, top.pc, 1'b0);
      end else if (!head_known) begin
        push_ctrl(FETCH_REDIRECT, top.pc, 1'b1);
      end
      stream = top.pc;
    endfunction

    function void branch(instr_t instr, mask_t active, ref pc_t stream);
      mask_t  taken;
      bit     taken_at_rpc;
      bit     fall_at_rpc;
      bit     same_rpc;
      int     depth;
      entry_t top;
      entry_t entry;
      taken = '0;
      for (int thread = 0; thread < WARP_WIDTH; thread++) begin
        if (active[thread]) begin
          if (!iterations[instr.pc].exists(thread)) begin
            iterations[instr.pc][thread] = 0;
          end
          taken[thread] = branch_condition(instr, warp, thread, iterations[instr.pc][thread]);
          iterations[instr.pc][thread]++;
        end
      end
      if (taken == '0) begin
        stream++;
        return;
      end
      if (taken == active) begin
        push_ctrl(FETCH_REDIRECT, instr.target, 1'b0);
        stream = instr.target;
        return;
      end
      taken_at_rpc = instr.target == instr.rpc;
      fall_at_rpc  = instr.pc + 1 == instr.rpc;
      if (taken_at_rpc && fall_at_rpc) begin
        stream++;
        return;
      end
      top = stack[$];
      same_rpc = instr.rpc == top.rpc;
      depth = stack.size() - int'(same_rpc) + int'(!taken_at_rpc) + int'(!fall_at_rpc);
      if (depth > STACK_DEPTH) begin
        trap(TRAP_STACK_OVERFLOW, instr.pc);
        return;
      end
      void'(stack.pop_back());
      if (!same_rpc) begin
        entry.pc   = instr.rpc;
        entry.rpc  = top.rpc;
        entry.mask = active;
        stack.push_back(entry);
      end
      if (!taken_at_rpc) begin
        entry.pc   = instr.target;
        entry.rpc  = instr.rpc;
        entry.mask = taken;
        stack.push_back(entry);
      end
      if (!fall_at_rpc) begin
        entry.pc   = instr.pc + 1;
        entry.rpc  = instr.rpc;
        entry.mask = active & ~taken;
        stack.push_back(entry);
        stream++;
      end else begin
        push_ctrl(FETCH_REDIRECT, instr.target, 1'b0);
        stream = instr.target;
      end
    endfunction

    function void run(pc_t start_pc, mask_t mask, int step_limit);
      entry_t base;
      pc_t    stream;
      bit     head_known;
      mask_t  active;
      instr_t instr;
      stack.delete();
      iterations.delete();
      trace.delete();
      ctrl.delete();
      trapped = 1'b0;
      finished = 1'b0;
      exited = '0;
      base.pc = start_pc;
      base.rpc = PC_NONE;
      base.mask = mask;
      stack.push_back(base);
      stream = start_pc;
      head_known = 1'b1;
      push_ctrl(FETCH_START, start_pc, 1'b0);
      for (int step = 0; step < step_limit; step++) begin
        active = stack[$].mask & ~exited;
        if (active == '0) begin
          if (stack.size() == 1) begin
            push_ctrl(FETCH_STOP, '0, 1'b0);
            finished = 1'b1;
            return;
          end
          pop_entry(stream, head_known);
          continue;
        end
        if (stack.size() > 1 && stream == stack[$].rpc) begin
          head_known = 1'b1;
          pop_entry(stream, head_known);
          continue;
        end
        instr = fetch_code(stream);
        trace.push_back('{pc: stream, mask: active});
        head_known = 1'b1;
        if (instr.unit > UNIT_CTRL || (instr.unit == UNIT_CTRL && instr.opcode > CTRL_BAR)) begin
          trap(TRAP_ILLEGAL, stream);
          finished = 1'b1;
          return;
        end
        if (instr.unit == UNIT_ALU && instr.branch) begin
          branch(instr, active, stream);
          if (trapped) begin
            finished = 1'b1;
            return;
          end
        end else if (instr.unit != UNIT_CTRL) begin
          stream++;
        end else begin
          unique case (instr.opcode)
            CTRL_JMP: begin
              push_ctrl(FETCH_REDIRECT, instr.target, 1'b0);
              stream = instr.target;
            end
            CTRL_EXIT: begin
              exited |= active;
              head_known = 1'b0;
              stream++;
            end
            default: stream++;
          endcase
        end
      end
    endfunction
  endclass

endpackage
