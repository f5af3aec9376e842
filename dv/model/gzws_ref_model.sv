// the model is a package of classes, named after its file
/* verilator lint_off DECLFILENAME */
// class members are read through handles and records are passed whole, which the
// unused-signal lint does not follow
/* verilator lint_off UNUSEDSIGNAL */
package gzws_ref_model;
  // fixed sizes and encodings only, every size of a build comes from config_t
  import gzws_pkg::DATA_W;
  import gzws_pkg::OPCODE_W;
  import gzws_pkg::NUM_SOURCES;
  import gzws_pkg::PC_NONE;
  import gzws_pkg::pc_t;
  import gzws_pkg::data_t;
  import gzws_pkg::variant_e;
  import gzws_pkg::VARIANT_R;
  import gzws_pkg::unit_e;
  import gzws_pkg::UNIT_ALU;
  import gzws_pkg::UNIT_MUL;
  import gzws_pkg::UNIT_SFU;
  import gzws_pkg::UNIT_CTRL;
  import gzws_pkg::CTRL_NOP;
  import gzws_pkg::CTRL_JMP;
  import gzws_pkg::CTRL_EXIT;
  import gzws_pkg::CTRL_BAR;
  import gzws_pkg::fetch_cmd_e;
  import gzws_pkg::trap_cause_e;
  import gzws_pkg::TRAP_STACK_OVERFLOW;
  import gzws_pkg::TRAP_ILLEGAL;
  import gzws_pkg::is_exec_unit;

  typedef struct packed {
    int num_warps;
    int warp_width;
    int num_lanes;
    int num_banks;
    int num_collectors;
    int num_regs;
    int stack_depth;
    int group_size;
    variant_e variant;
  } config_t;

  // records of one configuration, laid out as at the ports of gzws_top
  class gzws_ref_types #(
      config_t CONFIG
  );
    localparam int ROWS = CONFIG.warp_width / CONFIG.num_lanes;
    localparam int WARP_W = $clog2(CONFIG.num_warps);
    localparam int REG_W = $clog2(CONFIG.num_regs);
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int THREAD_COUNT_W = $clog2(CONFIG.warp_width + 1);
    localparam int WG_SIZE_W = $clog2(CONFIG.num_warps + 1);

    typedef logic [WARP_W-1:0] warp_t;
    typedef logic [REG_W-1:0] reg_t;
    typedef logic [ROW_W-1:0] row_t;
    typedef logic [CONFIG.warp_width-1:0] mask_t;
    typedef logic [CONFIG.num_lanes-1:0] lanes_t;
    typedef logic [CONFIG.num_lanes-1:0][ROW_W-1:0] lane_rows_t;
    typedef logic [CONFIG.num_lanes-1:0][DATA_W-1:0] lane_data_t;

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

    typedef struct packed {
      warp_t  warp;
      instr_t instr;
    } fetch_instr_t;

    typedef struct packed {
      warp_t warp;
      fetch_cmd_e cmd;
      pc_t pc;
    } fetch_ctrl_t;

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

    typedef struct packed {
      warp_t warp;
      reg_t  dst_reg;
      logic  dst_valid;
      logic  branch;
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
      logic  trapped;
    } done_t;

    // model state
    typedef struct packed {
      pc_t   pc;
      pc_t   rpc;
      mask_t mask;
    } stack_entry_t;

    typedef struct packed {
      pc_t   pc;
      mask_t mask;
      unit_e unit;
    } trace_entry_t;
  endclass

  typedef enum int {
    WARP_RUNNING,
    WARP_BARRIER,
    WARP_FINISHED,
    WARP_TRAPPED
  } warp_state_e;

  // execution-unit results, shared by the model and the unit models
  function automatic data_t rotate_left(data_t value, data_t amount);
    logic [4:0] shift;
    shift = amount[4:0];
    return (value << shift) | (value >> ((32 - shift) % 32));
  endfunction

  function automatic data_t alu_binary(logic [3:0] operation, data_t a, data_t b);
    case (operation)
      4'h0: return a + b;
      4'h1: return a - b;
      4'h2: return a & b;
      4'h3: return a | b;
      4'h4: return a ^ b;
      4'h5: return ~a;
      4'h6: return a << b[4:0];
      4'h7: return a >> b[4:0];
      4'h8: return data_t'($signed(a) >>> b[4:0]);
      4'h9: return rotate_left(a, b);
      4'hA: return rotate_left(a, 32 - {27'd0, b[4:0]});
      default: return '0;
    endcase
  endfunction

  function automatic data_t alu_compare(logic [1:0] operation, data_t a, data_t b);
    case (operation)
      2'd0: return data_t'(a == b);
      2'd1: return data_t'(a != b);
      2'd2: return data_t'($signed(a) < $signed(b));
      default: return data_t'(a < b);
    endcase
  endfunction

  function automatic logic branch_condition(logic [7:0] opcode, data_t a, data_t b, data_t imm);
    data_t other;
    other = opcode[3] ? imm : b;
    case (opcode[2:0])
      3'd0: return a == other;
      3'd1: return a != other;
      3'd2: return $signed(a) < $signed(other);
      3'd3: return $signed(a) >= $signed(other);
      3'd4: return a < other;
      3'd5: return a >= other;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic is_branch_opcode(logic [7:0] opcode);
    return opcode inside {[8'h50 : 8'h55], [8'h58 : 8'h5D]};
  endfunction

  function automatic data_t alu_result(logic [7:0] opcode, data_t a, data_t b, data_t c, data_t imm,
                                       int thread);
    if (opcode <= 8'h0A) return alu_binary(opcode[3:0], a, b);
    if (opcode >= 8'h10 && opcode <= 8'h1A && opcode != 8'h15)
      return alu_binary(opcode[3:0], a, imm);
    if (opcode >= 8'h20 && opcode <= 8'h23) return alu_compare(opcode[1:0], a, b);
    if (opcode >= 8'h30 && opcode <= 8'h33) return alu_compare(opcode[1:0], a, imm);
    case (opcode)
      8'h28:   return (c != 0) ? a : b;
      8'h29:   return a + b + c;
      8'h2A:   return a ^ b ^ c;
      8'h2B:   return a & ~b;
      8'h2C:   return (a & b) | (a & c) | (b & c);
      8'h2D:   return (a & b) | (~a & c);
      8'h40:   return imm;
      8'h41:   return a;
      8'h42:   return data_t'(thread);
      default: return '0;
    endcase
  endfunction

  function automatic data_t mul_result(logic [7:0] opcode, data_t a, data_t b, data_t c);
    logic [63:0] unsigned_product;
    logic signed [63:0] signed_product;
    unsigned_product = {32'd0, a} * {32'd0, b};
    signed_product   = $signed({{32{a[31]}}, a}) * $signed({{32{b[31]}}, b});
    case (opcode)
      8'h00:   return unsigned_product[31:0];
      8'h01:   return unsigned_product[63:32];
      8'h02:   return signed_product[63:32];
      8'h03:   return unsigned_product[31:0] + c;
      default: return '0;
    endcase
  endfunction

  function automatic data_t sfu_result(logic [7:0] opcode, data_t a);
    data_t result;
    result = '0;
    case (opcode)
      8'h00: begin
        result = 32;
        for (int bit_index = 31; bit_index >= 0; bit_index--) begin
          if (a[bit_index]) begin
            result = data_t'(31 - bit_index);
            break;
          end
        end
      end
      8'h01: result = data_t'($countones(a));
      8'h02:
      for (int bit_index = 0; bit_index < 32; bit_index++) result[bit_index] = a[31-bit_index];
      8'h03: result = {a[7:0], a[15:8], a[23:16], a[31:24]};
      default: result = '0;
    endcase
    return result;
  endfunction

  class gzws_ref_launch #(
      config_t CONFIG
  );
    pc_t   pc;
    int    thread_count;
    int    workgroup;
    int    workgroup_size;
    data_t init_value[CONFIG.num_regs][CONFIG.warp_width];
    bit    init_valid[CONFIG.num_regs];
  endclass

  class gzws_ref_subwarp #(
      config_t CONFIG
  );
    typedef gzws_ref_types#(CONFIG)::lanes_t lanes_t;
    typedef gzws_ref_types#(CONFIG)::lane_rows_t lane_rows_t;
    typedef gzws_ref_types#(CONFIG)::lane_data_t lane_data_t;

    lanes_t lane_valid;
    lane_rows_t lane_row;
    lane_data_t [NUM_SOURCES-1:0] operand;
    bit seen;
  endclass

  class gzws_ref_instance #(
      config_t CONFIG
  );
    typedef gzws_ref_types#(CONFIG)::instr_t instr_t;
    typedef gzws_ref_types#(CONFIG)::mask_t mask_t;

    int launch_index;
    int serial;
    instr_t instr;
    mask_t mask;
    int remaining;
    gzws_ref_subwarp #(CONFIG) subwarps[$];
  endclass

  class gzws_ref_warp #(
      config_t CONFIG
  );
    typedef gzws_ref_types#(CONFIG)::mask_t mask_t;
    typedef gzws_ref_types#(CONFIG)::stack_entry_t stack_entry_t;
    typedef gzws_ref_types#(CONFIG)::trace_entry_t trace_entry_t;

    int launch_index;
    gzws_ref_launch #(CONFIG) launch;
    warp_state_e state;
    data_t regs[CONFIG.num_regs][CONFIG.warp_width];
    bit known[CONFIG.num_regs][CONFIG.warp_width];
    stack_entry_t stack[$];
    mask_t exited;
    pc_t position;
    trace_entry_t trace[$];
    gzws_ref_instance #(CONFIG) exec[$];
    pc_t redirects[$];
    trap_cause_e trap_cause;
    pc_t trap_pc;
    int steps;
    int deepest;
  endclass

  class gzws_ref_model #(
      config_t CONFIG
  );
    localparam int WARP_WIDTH = CONFIG.warp_width;
    localparam int NUM_LANES = CONFIG.num_lanes;
    localparam int NUM_REGS = CONFIG.num_regs;
    localparam int ROWS = WARP_WIDTH / NUM_LANES;
    typedef gzws_ref_types#(CONFIG)::row_t row_t;
    typedef gzws_ref_types#(CONFIG)::mask_t mask_t;
    typedef gzws_ref_types#(CONFIG)::instr_t instr_t;
    typedef gzws_ref_types#(CONFIG)::stack_entry_t stack_entry_t;

    instr_t code[$];
    gzws_ref_launch #(CONFIG) launches[$];
    data_t memory[int unsigned];
    bit memory_written[int unsigned];
    gzws_ref_warp #(CONFIG) warps[$];
    string errors[$];
    int max_steps = 200000;
    int total_subwarps;

    function instr_t fetch(pc_t pc);
      instr_t filler;
      if (pc < pc_t'(code.size())) return code[pc];
      filler = '0;
      filler.pc = pc;
      filler.unit = UNIT_CTRL;
      filler.opcode = 8'hFF;
      return filler;
    endfunction

    function void report(gzws_ref_warp#(CONFIG) warp, string message);
      errors.push_back($sformatf(
                       "model: launch %0d pc %0d: %s", warp.launch_index, warp.position, message));
    endfunction

    // sub-warp shapes of one instruction
    function void form_subwarps(mask_t mask, ref gzws_ref_subwarp#(CONFIG) subwarps[$]);
      gzws_ref_subwarp #(CONFIG) subwarp;
      subwarps.delete();
      if (CONFIG.variant == VARIANT_R) begin
        for (int row = 0; row < ROWS; row++) begin
          if (mask[row*NUM_LANES+:NUM_LANES] != '0) begin
            subwarp = new();
            subwarp.lane_valid = mask[row*NUM_LANES+:NUM_LANES];
            for (int lane = 0; lane < NUM_LANES; lane++) subwarp.lane_row[lane] = row_t'(row);
            subwarps.push_back(subwarp);
          end
        end
      end else begin
        int column_rows[NUM_LANES][$];
        int depth;
        depth = 0;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          for (int row = 0; row < ROWS; row++)
          if (mask[row*NUM_LANES+lane]) column_rows[lane].push_back(row);
          if (column_rows[lane].size() > depth) depth = column_rows[lane].size();
        end
        for (int index = 0; index < depth; index++) begin
          subwarp = new();
          subwarp.lane_valid = '0;
          subwarp.lane_row = '0;
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            if (column_rows[lane].size() > index) begin
              subwarp.lane_valid[lane] = 1'b1;
              subwarp.lane_row[lane]   = row_t'(column_rows[lane][index]);
            end
          end
          subwarps.push_back(subwarp);
        end
      end
    endfunction

    // the branch flag of a MUL, SFU or LSU instruction is ignored
    static function bit is_branch(instr_t instr);
      return instr.unit == UNIT_ALU && instr.branch;
    endfunction

    function mask_t active_mask(gzws_ref_warp#(CONFIG) warp);
      return warp.stack[$].mask & ~warp.exited;
    endfunction

    // move the stream and apply the pop rules
    function void advance(gzws_ref_warp#(CONFIG) warp, pc_t next_pc, bit redirect);
      warp.position = next_pc;
      if (redirect) warp.redirects.push_back(next_pc);
      forever begin
        if (warp.stack.size() == 0) begin
          warp.state = WARP_FINISHED;
          return;
        end
        if ((warp.stack[$].mask & ~warp.exited) == '0) begin
          void'(warp.stack.pop_back());
          if (warp.stack.size() == 0) begin
            warp.state = WARP_FINISHED;
            return;
          end
          if (warp.stack[$].pc != warp.position) begin
            warp.position = warp.stack[$].pc;
            warp.redirects.push_back(warp.position);
          end
        end else if (warp.stack[$].rpc != PC_NONE && warp.position == warp.stack[$].rpc) begin
          void'(warp.stack.pop_back());
          if (warp.stack.size() == 0) begin
            report(warp, "pop below the base entry");
            warp.state = WARP_TRAPPED;
            return;
          end
          if (warp.stack[$].pc != warp.position) begin
            warp.position = warp.stack[$].pc;
            warp.redirects.push_back(warp.position);
          end
        end else begin
          return;
        end
      end
    endfunction

    function void trap(gzws_ref_warp#(CONFIG) warp, trap_cause_e cause, pc_t pc);
      warp.state = WARP_TRAPPED;
      warp.trap_cause = cause;
      warp.trap_pc = pc;
    endfunction

    function void branch(gzws_ref_warp#(CONFIG) warp, instr_t instr, mask_t mask, mask_t taken);
      mask_t not_taken;
      stack_entry_t next_stack[$];
      pc_t top_rpc;
      bit push_taken;
      bit push_not_taken;
      taken = taken & mask;
      not_taken = mask & ~taken;
      if (taken == '0) begin
        advance(warp, instr.pc + 1, 1'b0);
        return;
      end
      if (taken == mask) begin
        advance(warp, instr.target, 1'b1);
        return;
      end

      // divergence
      next_stack = warp.stack;
      top_rpc = next_stack[$].rpc;
      push_taken = instr.target != instr.rpc;
      push_not_taken = (instr.pc + 1) != instr.rpc;
      if (instr.rpc == top_rpc) void'(next_stack.pop_back());
      else next_stack[$] = '{pc: instr.rpc, rpc: top_rpc, mask: mask};
      if (push_taken) next_stack.push_back('{pc: instr.target, rpc: instr.rpc, mask: taken});
      if (push_not_taken)
        next_stack.push_back('{pc: instr.pc + 1, rpc: instr.rpc, mask: not_taken});
      if (next_stack.size() > CONFIG.stack_depth) begin
        trap(warp, TRAP_STACK_OVERFLOW, instr.pc);
        return;
      end
      warp.stack = next_stack;
      if (warp.stack.size() > warp.deepest) warp.deepest = warp.stack.size();
      if (push_not_taken || !push_taken) advance(warp, instr.pc + 1, 1'b0);
      else advance(warp, instr.target, 1'b1);
    endfunction

    function void execute_unit(gzws_ref_warp#(CONFIG) warp, instr_t instr, mask_t mask);
      gzws_ref_instance #(CONFIG) occurrence;
      mask_t taken;
      data_t results[WARP_WIDTH];
      occurrence = new();
      occurrence.launch_index = warp.launch_index;
      occurrence.serial = warp.exec.size();
      occurrence.instr = instr;
      occurrence.mask = mask;
      form_subwarps(mask, occurrence.subwarps);
      occurrence.remaining = occurrence.subwarps.size();
      total_subwarps += occurrence.subwarps.size();
      taken = '0;

      // operands and results in sub-warp order, lanes ascending
      foreach (occurrence.subwarps[index]) begin
        gzws_ref_subwarp #(CONFIG) subwarp;
        subwarp = occurrence.subwarps[index];
        subwarp.operand = '0;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          int thread;
          data_t operands[NUM_SOURCES];
          data_t value;
          int unsigned address;
          if (!subwarp.lane_valid[lane]) continue;
          thread = int'(subwarp.lane_row[lane]) * NUM_LANES + lane;
          for (int source = 0; source < NUM_SOURCES; source++) begin
            operands[source] = '0;
            if (instr.src_valid[source]) begin
              if (!warp.known[instr.src_reg[source]][thread])
                report(warp, $sformatf(
                       "thread %0d reads r%0d before it is written", thread, instr.src_reg[source]
                       ));
              operands[source] = warp.regs[instr.src_reg[source]][thread];
            end
            subwarp.operand[source][lane] = operands[source];
          end
          value = '0;
          case (instr.unit)
            UNIT_ALU: begin
              if (instr.branch)
                taken[thread] = branch_condition(instr.opcode, operands[0], operands[1], instr.imm);
              else
                value = alu_result(
                    instr.opcode, operands[0], operands[1], operands[2], instr.imm, thread
                );
            end
            UNIT_MUL: value = mul_result(instr.opcode, operands[0], operands[1], operands[2]);
            UNIT_SFU: value = sfu_result(instr.opcode, operands[0]);
            default: begin
              address = (operands[0] + instr.imm) >> 2;
              if (instr.opcode == 8'h00) value = memory.exists(address) ? memory[address] : '0;
              else if (instr.opcode == 8'h01) begin
                memory[address] = operands[1];
                memory_written[address] = 1'b1;
              end
            end
          endcase
          results[thread] = value;
        end
      end
      warp.exec.push_back(occurrence);

      // writeback
      if (instr.dst_valid && !is_branch(instr)) begin
        for (int thread = 0; thread < WARP_WIDTH; thread++) begin
          if (mask[thread]) begin
            warp.regs[instr.dst_reg][thread]  = results[thread];
            warp.known[instr.dst_reg][thread] = 1'b1;
          end
        end
      end

      if (is_branch(instr)) branch(warp, instr, mask, taken);
      else advance(warp, instr.pc + 1, 1'b0);
    endfunction

    function void step(gzws_ref_warp#(CONFIG) warp);
      instr_t instr;
      mask_t  mask;
      instr = fetch(warp.position);
      mask  = active_mask(warp);
      warp.trace.push_back('{pc: warp.position, mask: mask, unit: instr.unit});
      warp.steps++;
      if (warp.steps > max_steps) begin
        report(warp, "step limit reached");
        warp.state = WARP_TRAPPED;
        return;
      end
      if (is_exec_unit(instr.unit)) begin
        execute_unit(warp, instr, mask);
        return;
      end
      if (instr.unit != UNIT_CTRL) begin
        trap(warp, TRAP_ILLEGAL, warp.position);
        return;
      end
      case (instr.opcode)
        CTRL_NOP: advance(warp, warp.position + 1, 1'b0);
        CTRL_JMP: advance(warp, instr.target, 1'b1);
        CTRL_EXIT: begin
          int redirects_before;
          redirects_before = warp.redirects.size();
          warp.exited |= mask;
          advance(warp, warp.position + 1, 1'b0);
          // the block may redirect to the new top's pc even where the stream reaches it anyway
          if (warp.state != WARP_FINISHED && warp.redirects.size() == redirects_before) begin
            warp.redirects.push_back(warp.position);
          end
        end
        CTRL_BAR: begin
          warp.state = WARP_BARRIER;
          advance(warp, warp.position + 1, 1'b0);
        end
        default:  trap(warp, TRAP_ILLEGAL, warp.position);
      endcase
    endfunction

    function void initialize();
      warps.delete();
      total_subwarps = 0;
      foreach (launches[index]) begin
        gzws_ref_warp #(CONFIG) warp;
        mask_t mask;
        warp = new();
        warp.launch_index = index;
        warp.launch = launches[index];
        warp.state = WARP_RUNNING;
        warp.exited = '0;
        warp.position = launches[index].pc;
        warp.steps = 0;
        warp.deepest = 1;
        mask = '0;
        for (int thread = 0; thread < WARP_WIDTH; thread++)
        mask[thread] = thread < launches[index].thread_count;
        warp.stack.push_back('{pc: launches[index].pc, rpc: PC_NONE, mask: mask});
        for (int register_index = 0; register_index < NUM_REGS; register_index++) begin
          for (int thread = 0; thread < WARP_WIDTH; thread++) begin
            warp.known[register_index][thread] = launches[index].init_valid[register_index];
            warp.regs[register_index][thread]  = launches[index].init_value[register_index][thread];
          end
        end
        warps.push_back(warp);
      end
    endfunction

    // warps run in launch order, each up to a barrier or its end
    function void run();
      bit progress;
      initialize();
      do begin
        progress = 1'b0;
        foreach (warps[index]) begin
          while (warps[index].state == WARP_RUNNING) begin
            step(warps[index]);
            progress = 1'b1;
          end
        end
        foreach (warps[index]) begin
          int waiting;
          int completed;
          if (warps[index].state != WARP_BARRIER) continue;
          waiting   = 0;
          completed = 0;
          foreach (warps[other]) begin
            if (other / warps[other].launch.workgroup_size != index / warps[index].launch.workgroup_size)
              continue;
            if (warps[other].state == WARP_BARRIER) waiting++;
            if (warps[other].state inside {WARP_FINISHED, WARP_TRAPPED}) completed++;
          end
          if (waiting + completed == warps[index].launch.workgroup_size) begin
            foreach (warps[other]) begin
              if (other / warps[other].launch.workgroup_size == index / warps[index].launch.workgroup_size &&
                  warps[other].state == WARP_BARRIER)
                warps[other].state = WARP_RUNNING;
            end
            progress = 1'b1;
          end
        end
      end while (progress);
      foreach (warps[index]) begin
        if (warps[index].state == WARP_BARRIER) report(warps[index], "barrier never opens");
      end
    endfunction

  endclass

endpackage
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
