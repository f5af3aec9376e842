package gzws_reconv_programs_pkg;
  import gzws_pkg::*;
  import gzws_reconv_tb_pkg::*;

  int max_nest = 4;
  pc_t program_base = 32'h0010_0000;

  function automatic unit_e random_unit();
    return unit_e'($urandom_range(0, 3));
  endfunction

  function automatic void random_condition(output condition_e condition, output int imm);
    unique case ($urandom_range(
        0, 2
    ))
      0: begin
        condition = COND_BELOW;
        imm = $urandom_range(1, WARP_WIDTH - 1);
      end
      1: begin
        condition = COND_AT_OR_ABOVE;
        imm = $urandom_range(1, WARP_WIDTH - 1);
      end
      default: begin
        condition = COND_HASH;
        imm = $urandom();
      end
    endcase
  endfunction

  // if (taken) else-block else then-block
  function automatic void emit_if_else(condition_e condition, int imm, int nest, bit allow_barrier);
    pc_t branch_pc;
    pc_t jump_pc;
    pc_t else_pc;
    branch_pc = emit_branch(condition, imm);
    emit_block(nest + 1, $urandom_range(1, 3), allow_barrier);
    jump_pc = emit_ctrl(CTRL_JMP);
    else_pc = emit_pc;
    emit_block(nest + 1, $urandom_range(1, 3), allow_barrier);
    patch(branch_pc, else_pc, emit_pc);
    patch(jump_pc, emit_pc, '0);
  endfunction

  // taken threads skip the block
  function automatic void emit_if(condition_e condition, int imm, int nest, bit allow_barrier);
    pc_t branch_pc;
    branch_pc = emit_branch(condition, imm);
    emit_block(nest + 1, $urandom_range(1, 3), allow_barrier);
    patch(branch_pc, emit_pc, emit_pc);
  endfunction

  // thread t runs the body t mod imm + 1 times
  function automatic void emit_loop(int imm, int nest, bit allow_barrier);
    pc_t head_pc;
    pc_t branch_pc;
    head_pc = emit_pc;
    emit_block(nest + 1, $urandom_range(1, 3), allow_barrier);
    branch_pc = emit_branch(COND_LOOP, imm);
    patch(branch_pc, head_pc, emit_pc);
  endfunction

  // taken threads exit
  function automatic void emit_exit_if(condition_e condition, int imm, int nest, bit allow_barrier);
    pc_t branch_pc;
    pc_t jump_pc;
    pc_t exit_pc;
    branch_pc = emit_branch(condition, imm);
    emit_block(nest + 1, $urandom_range(0, 2), allow_barrier);
    jump_pc = emit_ctrl(CTRL_JMP);
    exit_pc = emit_ctrl(CTRL_EXIT);
    patch(branch_pc, exit_pc, emit_pc);
    patch(jump_pc, emit_pc, '0);
  endfunction

  function automatic void emit_block(int nest, int length, bit allow_barrier);
    condition_e condition;
    int         imm;
    int         choice;
    pc_t        jump_pc;
    for (int index = 0; index < length; index++) begin
      choice = $urandom_range(0, 99);
      random_condition(condition, imm);
      if (nest >= max_nest || choice < 40) begin
        emit_op(random_unit());
      end else if (choice < 52) begin
        emit_if_else(condition, imm, nest, allow_barrier);
      end else if (choice < 62) begin
        emit_if(condition, imm, nest, allow_barrier);
      end else if (choice < 72) begin
        emit_loop($urandom_range(1, 4), nest, allow_barrier);
      end else if (choice < 78) begin
        emit_exit_if(condition, imm, nest, allow_barrier);
      end else if (choice < 84) begin
        emit_if(($urandom_range(0, 1) != 0) ? COND_ALWAYS : COND_NEVER, 0, nest, allow_barrier);
      end else if (choice < 88) begin
        jump_pc = emit_ctrl(CTRL_JMP);
        void'(emit(UNIT_CTRL, 8'hff, '0, 1'b0, '0, '0));
        patch(jump_pc, emit_pc, '0);
      end else if (choice < 92) begin
        void'(emit_ctrl(CTRL_NOP));
      end else if (choice < 96 && allow_barrier && nest == 0) begin
        void'(emit_ctrl(CTRL_BAR));
      end else begin
        emit_op(random_unit());
      end
    end
  endfunction

  // each program gets its own region of the program memory
  function automatic pc_t random_program(bit allow_barrier);
    pc_t base;
    base = program_base;
    program_base += 32'h0004_0000;
    emit_pc = base;
    emit_block(0, $urandom_range(3, 8), allow_barrier);
    void'(emit_ctrl(CTRL_EXIT));
    return base;
  endfunction

  // levels of if-then, each one entry deeper, thresholds falling so every level diverges
  function automatic pc_t nested_program(pc_t base, int levels);
    pc_t branch_pc[$];
    emit_pc = base;
    for (int level = 0; level < levels; level++) begin
      branch_pc.push_back(emit_branch(COND_AT_OR_ABOVE, WARP_WIDTH - 1 - level * (WARP_WIDTH / 32)
                          ));
      emit_op();
    end
    emit_op(UNIT_MUL);
    for (int level = levels - 1; level >= 0; level--) begin
      patch(branch_pc[level], emit_pc, emit_pc);
      emit_op();
    end
    void'(emit_ctrl(CTRL_EXIT));
    return base;
  endfunction

  // if-else levels take two entries each, topped with if-then levels
  function automatic pc_t nested_else_program(pc_t base, int pairs, int singles);
    pc_t branch_pc[$];
    pc_t jump_pc  [$];
    emit_pc = base;
    for (int level = 0; level < pairs; level++) begin
      branch_pc.push_back(emit_branch(COND_AT_OR_ABOVE, WARP_WIDTH - 1 - level));
    end
    for (int level = 0; level < singles; level++) begin
      branch_pc.push_back(emit_branch(COND_AT_OR_ABOVE, WARP_WIDTH - 1 - pairs - level));
    end
    emit_op();
    for (int level = singles - 1; level >= 0; level--) begin
      patch(branch_pc[pairs+level], emit_pc, emit_pc);
      emit_op();
    end
    for (int level = pairs - 1; level >= 0; level--) begin
      jump_pc.push_back(emit_ctrl(CTRL_JMP));
      patch(branch_pc[level], emit_pc, '0);
      emit_op(UNIT_SFU);
      patch(jump_pc[$], emit_pc, '0);
      code[branch_pc[level]].rpc = emit_pc;
      emit_op();
    end
    void'(emit_ctrl(CTRL_EXIT));
    return base;
  endfunction

  // loop whose threads leave over several iterations, body long enough to keep the branch out
  function automatic pc_t loop_program(pc_t base, int trips);
    pc_t head_pc;
    pc_t branch_pc;
    emit_pc = base;
    emit_op();
    head_pc = emit_pc;
    emit_op(UNIT_LSU);
    emit_op();
    branch_pc = emit_branch(COND_LOOP, trips);
    patch(branch_pc, head_pc, emit_pc);
    emit_op();
    emit_op(UNIT_MUL);
    void'(emit_ctrl(CTRL_EXIT));
    return base;
  endfunction

  // uniform branches inside both paths of a divergent one
  function automatic pc_t uniform_program(pc_t base);
    pc_t branch_pc;
    pc_t inner_pc;
    pc_t jump_pc;
    pc_t else_pc;
    emit_pc   = base;
    branch_pc = emit_branch(COND_BELOW, WARP_WIDTH / 2);
    inner_pc  = emit_branch(COND_ALWAYS, 0);
    emit_op();
    patch(inner_pc, emit_pc, emit_pc);
    inner_pc = emit_branch(COND_NEVER, 0);
    emit_op();
    patch(inner_pc, emit_pc, emit_pc);
    jump_pc  = emit_ctrl(CTRL_JMP);
    else_pc  = emit_pc;
    inner_pc = emit_branch(COND_ALWAYS, 0);
    emit_op();
    emit_op();
    patch(inner_pc, emit_pc, emit_pc + 1);
    emit_op();
    patch(branch_pc, else_pc, emit_pc);
    patch(jump_pc, emit_pc, '0);
    emit_op();
    void'(emit_ctrl(CTRL_EXIT));
    return base;
  endfunction

  // the taken path exits entirely, later the fall-through path exits too
  function automatic pc_t path_exit_program(pc_t base);
    pc_t branch_pc;
    pc_t jump_pc;
    pc_t exit_pc;
    emit_pc   = base;
    branch_pc = emit_branch(COND_BELOW, WARP_WIDTH / 4);
    emit_op();
    emit_op(UNIT_LSU);
    jump_pc = emit_ctrl(CTRL_JMP);
    exit_pc = emit_ctrl(CTRL_EXIT);
    patch(branch_pc, exit_pc, emit_pc);
    patch(jump_pc, emit_pc, '0);
    emit_op();
    branch_pc = emit_branch(COND_HASH, 77);
    void'(emit_ctrl(CTRL_EXIT));
    emit_op();
    patch(branch_pc, emit_pc - 1, emit_pc);
    emit_op();
    void'(emit_ctrl(CTRL_EXIT));
    return base;
  endfunction

  // long-latency work right before the exit
  function automatic pc_t drain_program(pc_t base);
    emit_pc = base;
    emit_op(UNIT_LSU);
    emit_op(UNIT_LSU);
    emit_op(UNIT_MUL);
    void'(emit_ctrl(CTRL_EXIT));
    return base;
  endfunction

  // reconverge to the base entry, then jump back onto the old rpc
  function automatic pc_t base_rpc_program(pc_t base);
    pc_t branch_pc;
    pc_t jump_pc;
    pc_t else_pc;
    pc_t loop_pc;
    emit_pc   = base;
    branch_pc = emit_branch(COND_BELOW, WARP_WIDTH / 2 + 3);
    emit_op();
    jump_pc = emit_ctrl(CTRL_JMP);
    else_pc = emit_pc;
    emit_op();
    patch(branch_pc, else_pc, emit_pc);
    patch(jump_pc, emit_pc, '0);
    emit_op();
    loop_pc = emit_branch(COND_ONCE, 0);
    patch(loop_pc, code[branch_pc].rpc, emit_pc);
    emit_op();
    void'(emit_ctrl(CTRL_EXIT));
    return base;
  endfunction

  // jumps over illegal words, then an illegal control opcode
  function automatic pc_t jump_program(pc_t base, bit end_illegal);
    pc_t jump_pc;
    emit_pc = base;
    emit_op();
    jump_pc = emit_ctrl(CTRL_JMP);
    void'(emit(UNIT_CTRL, 8'h07, '0, 1'b0, '0, '0));
    void'(emit(unit_e'(3'd5), 8'h00, '0, 1'b0, '0, '0));
    patch(jump_pc, emit_pc, '0);
    emit_op();
    if (end_illegal) begin
      void'(emit(UNIT_CTRL, 8'h04, '0, 1'b0, '0, '0));
    end else begin
      void'(emit(unit_e'(3'd6), 8'h00, '0, 1'b0, '0, '0));
    end
    return base;
  endfunction

  // work, an optional barrier, more work, exit
  function automatic pc_t barrier_program(pc_t base, bit with_barrier, int work);
    emit_pc = base;
    for (int index = 0; index < work; index++) begin
      emit_op(UNIT_LSU);
    end
    if (with_barrier) begin
      void'(emit_ctrl(CTRL_BAR));
    end
    emit_op();
    if (with_barrier) begin
      void'(emit_ctrl(CTRL_BAR));
    end
    emit_op();
    void'(emit_ctrl(CTRL_EXIT));
    return base;
  endfunction

endpackage
