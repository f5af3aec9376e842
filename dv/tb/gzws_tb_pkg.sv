// the package holds several classes, so no single name matches the file
/* verilator lint_off DECLFILENAME */
// records are passed whole and each class reads only the fields it needs
/* verilator lint_off UNUSEDSIGNAL */
package gzws_tb_pkg;
  // fixed sizes and encodings only, every size of a build comes from config_t
  import gzws_pkg::OPCODE_W;
  import gzws_pkg::NUM_SOURCES;
  import gzws_pkg::IBUF_DEPTH;
  import gzws_pkg::PC_NONE;
  import gzws_pkg::pc_t;
  import gzws_pkg::data_t;
  import gzws_pkg::unit_e;
  import gzws_pkg::UNIT_ALU;
  import gzws_pkg::UNIT_MUL;
  import gzws_pkg::UNIT_SFU;
  import gzws_pkg::UNIT_LSU;
  import gzws_pkg::UNIT_CTRL;
  import gzws_pkg::FETCH_START;
  import gzws_pkg::FETCH_REDIRECT;
  import gzws_pkg::FETCH_STOP;
  import gzws_pkg::unit_credits;
  import gzws_ref_model::*;

  // one log per testbench instance, so that two configurations can run side by side
  class gzws_tb_log;
    longint cycle;
    int error_count;
    string first_error;
    string prefix;

    function new(string name = "");
      prefix = name;
    endfunction

    function void next_cycle();
      cycle++;
    endfunction

    function void error(string message);
      if (error_count == 0) first_error = message;
      error_count++;
      if (error_count <= 20) $display("%sERROR cycle %0d: %s", prefix, cycle, message);
    endfunction

    // an end-of-run check is printed past the cap, so that every failed one is named
    function void end_error(string message);
      if (error_count == 0) first_error = message;
      error_count++;
      $display("%sERROR cycle %0d: %s", prefix, cycle, message);
    endfunction

    function void note(string message);
      $display("%scycle %0d: %s", prefix, cycle, message);
    endfunction
  endclass

  // xorshift64*, so that every stream depends on +seed alone
  class gzws_tb_random;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'd6364136223846793005 + 64'd1442695040888963407;
      if (state == 0) state = 1;
    endfunction

    function int unsigned next();
      longint unsigned product;
      state   = state ^ (state >> 12);
      state   = state ^ (state << 25);
      state   = state ^ (state >> 27);
      product = state * 64'd2685821657736338717;
      return product[63:32];
    endfunction

    function int range(int low, int high);
      if (high <= low) return low;
      return low + int'(next() % $unsigned(high - low + 1));
    endfunction

    function bit percent(int chance);
      return int'(next() % 100) < chance;
    endfunction
  endclass

  class gzws_tb_knobs;
    string values[string];

    function int get_int(string name, int default_value);
      int value;
      if ($value$plusargs({name, "=%d"}, value)) return value;
      if (values.exists(name)) return values[name].atoi();
      return default_value;
    endfunction

    function real get_real(string name, real default_value);
      real value;
      if ($value$plusargs({name, "=%f"}, value)) return value;
      if (values.exists(name)) return values[name].atoreal();
      return default_value;
    endfunction

    function bit exists(string name);
      if ($test$plusargs({name, "="})) return 1'b1;
      return values.exists(name);
    endfunction

    function string get_string(string name, string default_value);
      string value;
      if ($value$plusargs({name, "=%s"}, value)) return value;
      if (values.exists(name)) return values[name];
      return default_value;
    endfunction
  endclass

  typedef enum int {
    FORM_RRR,
    FORM_RR,
    FORM_RRI,
    FORM_RRRR,
    FORM_MOVI,
    FORM_TID,
    FORM_BRANCH,
    FORM_BRANCH_IMM,
    FORM_LOAD,
    FORM_STORE,
    FORM_CTRL,
    FORM_JUMP
  } form_e;

  typedef struct {
    unit_e unit;
    logic [OPCODE_W-1:0] opcode;
    form_e form;
  } mnemonic_t;

  typedef struct {
    int unsigned address;
    int count;
  } region_t;

  typedef struct {
    int unsigned address;
    data_t words[$];
    string path;
  } digest_t;

  localparam string INCLUDE_FOLDER = "dv/tests/cases/";
  localparam int INCLUDE_DEPTH_MAX = 8;

  class gzws_tb_kernel #(
      config_t CONFIG
  );
    localparam int NUM_WARPS = CONFIG.num_warps;
    localparam int WARP_WIDTH = CONFIG.warp_width;
    localparam int NUM_LANES = CONFIG.num_lanes;
    localparam int NUM_REGS = CONFIG.num_regs;
    typedef gzws_ref_types#(CONFIG)::reg_t reg_t;
    typedef gzws_ref_types#(CONFIG)::instr_t instr_t;

    gzws_tb_log log;
    gzws_ref_model #(CONFIG) model;
    gzws_tb_knobs knobs;
    gzws_tb_random random;
    mnemonic_t mnemonics[string];
    int labels[string];
    data_t initial_memory[int unsigned];
    region_t check_regions[$];
    digest_t digests[$];
    string root;
    string name;
    int max_cycles;
    bit failed;

    local string line_files[$];
    local int line_numbers[$];

    function new(int seed, gzws_tb_log test_log);
      log = test_log;
      model = new();
      knobs = new();
      random = new(longint'(seed) + 64'd17);
      root = ".";
      name = "inline";
      max_cycles = 200000;
      add_mnemonics();
    endfunction

    local function void add(string mnemonic_name, unit_e unit, int opcode, form_e form);
      mnemonics[mnemonic_name] = '{unit: unit, opcode: OPCODE_W'(opcode), form: form};
    endfunction

    local function void add_mnemonics();
      string three[11] = '{
          "add",
          "sub",
          "and",
          "or",
          "xor",
          "",
          "shl",
          "shr",
          "sra",
          "rotl",
          "rotr"
      };
      string immediate[11] = '{
          "addi",
          "subi",
          "andi",
          "ori",
          "xori",
          "",
          "shli",
          "shri",
          "srai",
          "rotli",
          "rotri"
      };
      string compare[4] = '{"seq", "sne", "slt", "sltu"};
      string branches[6] = '{"beq", "bne", "blt", "bge", "bltu", "bgeu"};
      string sfu[4] = '{"clz", "popc", "brev", "bswap"};
      foreach (three[index]) begin
        if (three[index] != "") add(three[index], UNIT_ALU, index, FORM_RRR);
        if (immediate[index] != "") add(immediate[index], UNIT_ALU, 'h10 + index, FORM_RRI);
      end
      add("not", UNIT_ALU, 'h05, FORM_RR);
      foreach (compare[index]) begin
        add(compare[index], UNIT_ALU, 'h20 + index, FORM_RRR);
        add({compare[index], "i"}, UNIT_ALU, 'h30 + index, FORM_RRI);
      end
      add("sel", UNIT_ALU, 'h28, FORM_RRRR);
      add("add3", UNIT_ALU, 'h29, FORM_RRRR);
      add("xor3", UNIT_ALU, 'h2A, FORM_RRRR);
      add("andn", UNIT_ALU, 'h2B, FORM_RRR);
      add("maj", UNIT_ALU, 'h2C, FORM_RRRR);
      add("choose", UNIT_ALU, 'h2D, FORM_RRRR);
      add("movi", UNIT_ALU, 'h40, FORM_MOVI);
      add("mov", UNIT_ALU, 'h41, FORM_RR);
      add("tid", UNIT_ALU, 'h42, FORM_TID);
      foreach (branches[index]) begin
        add(branches[index], UNIT_ALU, 'h50 + index, FORM_BRANCH);
        add({branches[index], "i"}, UNIT_ALU, 'h58 + index, FORM_BRANCH_IMM);
      end
      add("mullo", UNIT_MUL, 0, FORM_RRR);
      add("mulhu", UNIT_MUL, 1, FORM_RRR);
      add("mulhs", UNIT_MUL, 2, FORM_RRR);
      add("mad", UNIT_MUL, 3, FORM_RRRR);
      foreach (sfu[index]) add(sfu[index], UNIT_SFU, index, FORM_RR);
      add("lw", UNIT_LSU, 0, FORM_LOAD);
      add("sw", UNIT_LSU, 1, FORM_STORE);
      add("nop", UNIT_CTRL, 0, FORM_CTRL);
      add("jmp", UNIT_CTRL, 1, FORM_JUMP);
      add("exit", UNIT_CTRL, 2, FORM_CTRL);
      add("bar", UNIT_CTRL, 3, FORM_CTRL);
    endfunction

    function void error_at(string file, int line, string message);
      log.error($sformatf("kernel %s line %0d: %s", file, line, message));
      failed = 1'b1;
    endfunction

    // line counts the lines of the kernel after its includes are expanded
    function void error(int line, string message);
      if (line >= 1 && line <= line_files.size())
        error_at(line_files[line-1], line_numbers[line-1], message);
      else error_at(name, line, message);
    endfunction

    static function void split(string line, ref string tokens[$]);
      string current;
      tokens.delete();
      current = "";
      for (int index = 0; index < line.len(); index++) begin
        byte character;
        character = line.getc(index);
        if (character == "#") break;
        if (character == " " || character == "\t" || character == "," || character == 8'd13 ||
            character == "\n") begin
          if (current.len() > 0) tokens.push_back(current);
          current = "";
        end else begin
          current = {current, line.substr(index, index)};
        end
      end
      if (current.len() > 0) tokens.push_back(current);
    endfunction

    static function bit parse_number(string text, output longint value);
      bit negative;
      int start;
      int base;
      value = 0;
      if (text.len() == 0) return 1'b0;
      negative = text.getc(0) == "-";
      start = negative ? 1 : 0;
      base = 10;
      if (text.len() > start + 2 && text.getc(
              start
          ) == "0" && (text.getc(
              start + 1
          ) == "x" || text.getc(
              start + 1
          ) == "X")) begin
        base = 16;
        start += 2;
      end
      if (start >= text.len()) return 1'b0;
      for (int index = start; index < text.len(); index++) begin
        byte character;
        int  digit;
        character = text.getc(index);
        if (character >= "0" && character <= "9") digit = int'(character) - int'("0");
        else if (base == 16 && character >= "a" && character <= "f")
          digit = int'(character) - int'("a") + 10;
        else if (base == 16 && character >= "A" && character <= "F")
          digit = int'(character) - int'("A") + 10;
        else return 1'b0;
        value = value * base + longint'(digit);
      end
      if (negative) value = -value;
      return 1'b1;
    endfunction

    function data_t number(int line, string text);
      longint value;
      if (!parse_number(text, value)) error(line, {"bad number ", text});
      return data_t'(value);
    endfunction

    function reg_t register(int line, string text);
      longint value;
      if (text.len() < 2 || text.getc(
              0
          ) != "r" || !parse_number(
              text.substr(1, text.len() - 1), value
          ) || value < 0 || value >= longint'(NUM_REGS)) begin
        error(line, {"bad register ", text});
        return '0;
      end
      return reg_t'(value);
    endfunction

    function pc_t target(int line, string text);
      if (labels.exists(text)) return pc_t'(labels[text]);
      if (text == "none") return PC_NONE;
      return pc_t'(number(line, text));
    endfunction

    static function bit read_lines(string path, ref string text[$]);
      int file;
      string line;
      text.delete();
      file = $fopen(path, "r");
      if (file == 0) return 1'b0;
      while ($fgets(line, file) > 0) text.push_back(line);
      $fclose(file);
      return 1'b1;
    endfunction

    function bit load_file(string path);
      string all_lines[$];
      if (!read_lines(path, all_lines)) begin
        log.error({"cannot open ", path});
        failed = 1'b1;
        return 1'b0;
      end
      return load_lines(all_lines);
    endfunction

    // Each .include line is replaced by the lines of its file, which are expanded in turn.
    // The depth limit stops a file that includes itself.
    local function void expand_includes(string source[$], ref string expanded[$]);
      int depths[$];
      int index;
      expanded = source;
      line_files.delete();
      line_numbers.delete();
      foreach (source[line_index]) begin
        line_files.push_back(name);
        line_numbers.push_back(line_index + 1);
        depths.push_back(0);
      end

      index = 0;
      while (index < expanded.size()) begin
        string tokens[$];
        string path;
        string text[$];
        int depth;
        split(expanded[index], tokens);
        if (tokens.size() == 0 || tokens[0] != ".include") begin
          index++;
          continue;
        end

        depth = depths[index] + 1;
        if (tokens.size() != 2) error(index + 1, ".include takes one path");
        else if (depth > INCLUDE_DEPTH_MAX)
          error(index + 1, $sformatf(".include nested deeper than %0d files", INCLUDE_DEPTH_MAX));
        else begin
          path = {INCLUDE_FOLDER, tokens[1]};
          if (!read_lines({root, "/", path}, text)) error(index + 1, {"cannot open ", path});
        end

        expanded.delete(index);
        line_files.delete(index);
        line_numbers.delete(index);
        depths.delete(index);
        for (int item = text.size() - 1; item >= 0; item--) begin
          expanded.insert(index, text[item]);
          line_files.insert(index, path);
          line_numbers.insert(index, item + 1);
          depths.insert(index, depth);
        end
      end
    endfunction

    function bit read_words(int line, string path, ref data_t words[$]);
      string text  [$];
      string tokens[$];
      if (!read_lines({root, "/", path}, text)) begin
        error(line, {"cannot open ", path});
        return 1'b0;
      end
      foreach (text[index]) begin
        split(text[index], tokens);
        foreach (tokens[word]) words.push_back(number(line, {"0x", tokens[word]}));
      end
      return 1'b1;
    endfunction

    function instr_t encode(int line, int pc, string tokens[$]);
      instr_t instr;
      mnemonic_t mnemonic;
      instr = '0;
      instr.pc = pc_t'(pc);
      if (tokens[0] == "raw") return encode_raw(line, pc, tokens);
      if (!mnemonics.exists(tokens[0])) begin
        error(line, {"unknown instruction ", tokens[0]});
        return instr;
      end
      mnemonic = mnemonics[tokens[0]];
      instr.unit = mnemonic.unit;
      instr.opcode = mnemonic.opcode;
      case (mnemonic.form)
        FORM_RRR, FORM_RR, FORM_RRI, FORM_RRRR, FORM_MOVI, FORM_TID, FORM_LOAD: begin
          int sources;
          int expected;
          sources = mnemonic.form == FORM_RRR ? 2 : mnemonic.form == FORM_RRRR ? 3 :
              mnemonic.form inside {FORM_RR, FORM_RRI, FORM_LOAD} ? 1 : 0;
          expected = 2 + sources + (mnemonic.form inside {FORM_RRI, FORM_MOVI, FORM_LOAD} ? 1 : 0);
          if (tokens.size() != expected) begin
            error(line, $sformatf("%s takes %0d operands", tokens[0], expected - 1));
            return instr;
          end
          if (tokens[1] != "-") begin
            instr.dst_valid = 1'b1;
            instr.dst_reg   = register(line, tokens[1]);
          end
          for (int source = 0; source < sources; source++) begin
            instr.src_valid[source] = 1'b1;
            instr.src_reg[source]   = register(line, tokens[2+source]);
          end
          if (mnemonic.form inside {FORM_RRI, FORM_MOVI, FORM_LOAD})
            instr.imm = number(line, tokens[tokens.size()-1]);
        end
        FORM_BRANCH, FORM_BRANCH_IMM: begin
          if (tokens.size() != 5) begin
            error(line, "a branch takes four operands");
            return instr;
          end
          instr.branch = 1'b1;
          instr.src_valid[0] = 1'b1;
          instr.src_reg[0] = register(line, tokens[1]);
          if (mnemonic.form == FORM_BRANCH) begin
            instr.src_valid[1] = 1'b1;
            instr.src_reg[1]   = register(line, tokens[2]);
          end else begin
            instr.imm = number(line, tokens[2]);
          end
          instr.target = target(line, tokens[3]);
          instr.rpc = target(line, tokens[4]);
        end
        FORM_STORE: begin
          if (tokens.size() != 4) begin
            error(line, "sw takes three operands");
            return instr;
          end
          instr.src_valid = 3'b011;
          instr.src_reg[1] = register(line, tokens[1]);
          instr.src_reg[0] = register(line, tokens[2]);
          instr.imm = number(line, tokens[3]);
        end
        FORM_JUMP: begin
          if (tokens.size() != 2) error(line, "jmp takes one operand");
          else instr.target = target(line, tokens[1]);
        end
        default: begin
          if (tokens.size() != 1) error(line, {tokens[0], " takes no operands"});
        end
      endcase
      return instr;
    endfunction

    function instr_t encode_raw(int line, int pc, string tokens[$]);
      instr_t instr;
      instr = '0;
      instr.pc = pc_t'(pc);
      for (int index = 1; index < tokens.size(); index++) begin
        int equals;
        string key;
        string value;
        equals = -1;
        for (int position = 0; position < tokens[index].len(); position++)
        if (tokens[index].getc(position) == "=") begin
          equals = position;
          break;
        end
        if (equals < 1) begin
          error(line, {"bad raw field ", tokens[index]});
          continue;
        end
        key   = tokens[index].substr(0, equals - 1);
        value = tokens[index].substr(equals + 1, tokens[index].len() - 1);
        case (key)
          "unit": instr.unit = unit_e'(number(line, value));
          "op": instr.opcode = OPCODE_W'(number(line, value));
          "d": begin
            instr.dst_valid = 1'b1;
            instr.dst_reg   = reg_t'(number(line, value));
          end
          "a": begin
            instr.src_valid[0] = 1'b1;
            instr.src_reg[0]   = reg_t'(number(line, value));
          end
          "b": begin
            instr.src_valid[1] = 1'b1;
            instr.src_reg[1]   = reg_t'(number(line, value));
          end
          "c": begin
            instr.src_valid[2] = 1'b1;
            instr.src_reg[2]   = reg_t'(number(line, value));
          end
          "imm": instr.imm = number(line, value);
          "branch": instr.branch = number(line, value) != 0;
          "target": instr.target = target(line, value);
          "rpc": instr.rpc = target(line, value);
          default: error(line, {"bad raw field ", key});
        endcase
      end
      return instr;
    endfunction

    function data_t init_value(int line, string kind, int launch_index, int thread);
      case (kind)
        "tid":   return data_t'(thread);
        "gtid":  return data_t'(launch_index * WARP_WIDTH + thread);
        "warp":  return data_t'(launch_index);
        "lane":  return data_t'(thread % NUM_LANES);
        "row":   return data_t'(thread / NUM_LANES);
        "rand":  return random.next();
        default: return number(line, kind);
      endcase
    endfunction

    // includes first, then two passes, labels first
    function bit load_lines(string kernel_text[$]);
      string source[$];
      string tokens[$];
      string instructions[$][$];
      int instruction_lines[$];
      string directives[$][$];
      int directive_lines[$];
      int warp_count;
      int workgroup_size;
      int thread_counts[$];
      int default_threads;
      pc_t entry;
      string init_kinds[int];
      int init_lines[int];

      expand_includes(kernel_text, source);
      if (failed) return 1'b0;

      foreach (source[line_index]) begin
        split(source[line_index], tokens);
        if (tokens.size() == 0) continue;
        while (tokens.size() > 0 && tokens[0].len() > 1 && tokens[0].getc(
            tokens[0].len() - 1
        ) == ":") begin
          string label;
          label = tokens[0].substr(0, tokens[0].len() - 2);
          if (labels.exists(label)) error(line_index + 1, {"label ", label, " is defined twice"});
          labels[label] = instructions.size();
          void'(tokens.pop_front());
        end
        if (tokens.size() == 0) continue;
        if (tokens[0].getc(0) == ".") begin
          directives.push_back(tokens);
          directive_lines.push_back(line_index + 1);
        end else begin
          instructions.push_back(tokens);
          instruction_lines.push_back(line_index + 1);
        end
      end

      model.code.delete();
      foreach (instructions[index])
      model.code.push_back(encode(instruction_lines[index], index, instructions[index]));

      warp_count = 1;
      workgroup_size = -1;
      default_threads = WARP_WIDTH;
      entry = '0;
      foreach (directives[index]) begin
        int line;
        line   = directive_lines[index];
        tokens = directives[index];
        case (tokens[0])
          ".warps": warp_count = int'(number(line, tokens[1]));
          ".resident_warps": begin
            warp_count = int'(number(line, tokens[1]));
            if (warp_count > NUM_WARPS) warp_count = NUM_WARPS;
          end
          ".threads": default_threads = int'(number(line, tokens[1]));
          ".threads_list": begin
            thread_counts.delete();
            for (int item = 1; item < tokens.size(); item++)
            thread_counts.push_back(int'(number(line, tokens[item])));
          end
          ".wgsize": workgroup_size = int'(number(line, tokens[1]));
          ".entry": entry = target(line, tokens[1]);
          ".init": begin
            if (tokens.size() != 3) error(line, ".init takes a register and a kind");
            else begin
              init_kinds[int'(register(line, tokens[1]))] = tokens[2];
              init_lines[int'(register(line, tokens[1]))] = line;
            end
          end
          ".mem": begin
            int unsigned address;
            address = number(line, tokens[1]);
            for (int item = 2; item < tokens.size(); item++)
            initial_memory[(address>>2)+item-2] = number(line, tokens[item]);
          end
          ".memfile": begin
            data_t words[$];
            int unsigned address;
            address = number(line, tokens[2]);
            if (read_words(line, tokens[1], words))
              foreach (words[item]) initial_memory[(address>>2)+item] = words[item];
          end
          ".check_mem":
          check_regions.push_back('{number(line, tokens[1]), int'(number(line, tokens[2]))});
          ".expect_digest": begin
            digest_t digest;
            digest.path = tokens[1];
            digest.address = number(line, tokens[2]);
            if (read_words(line, tokens[1], digest.words)) digests.push_back(digest);
          end
          ".max_cycles": max_cycles = int'(number(line, tokens[1]));
          ".include": error(line, ".include must start its line");
          ".knob": begin
            if (tokens.size() != 3) error(line, ".knob takes a name and a value");
            else knobs.values[tokens[1]] = tokens[2];
          end
          default: error(line, {"unknown directive ", tokens[0]});
        endcase
      end
      max_cycles = knobs.get_int("max_cycles", max_cycles);
      if (workgroup_size < 1) workgroup_size = warp_count;

      // launches
      model.launches.delete();
      for (int launch_index = 0; launch_index < warp_count; launch_index++) begin
        gzws_ref_launch #(CONFIG) launch;
        launch = new();
        launch.pc = entry;
        launch.thread_count =
            launch_index < thread_counts.size() ? thread_counts[launch_index] : default_threads;
        launch.workgroup = (launch_index / workgroup_size) % NUM_WARPS;
        launch.workgroup_size = workgroup_size;
        foreach (init_kinds[register_index]) begin
          launch.init_valid[register_index] = 1'b1;
          for (int thread = 0; thread < WARP_WIDTH; thread++)
          launch.init_value[register_index][thread] = init_value(
              init_lines[register_index], init_kinds[register_index], launch_index, thread);
        end
        model.launches.push_back(launch);
      end
      model.memory.delete();
      model.memory_written.delete();
      foreach (initial_memory[address]) model.memory[address] = initial_memory[address];
      return !failed;
    endfunction
  endclass

  class gzws_tb_fetch #(
      config_t CONFIG
  );
    localparam int NUM_WARPS = CONFIG.num_warps;
    typedef gzws_ref_types#(CONFIG)::warp_t warp_t;
    typedef gzws_ref_types#(CONFIG)::instr_t instr_t;
    typedef gzws_ref_types#(CONFIG)::fetch_instr_t fetch_instr_t;
    typedef gzws_ref_types#(CONFIG)::fetch_ctrl_t fetch_ctrl_t;

    gzws_tb_log log;
    instr_t code[$];
    gzws_tb_random random;
    int latency_min;
    int latency_max;
    bit same_cycle;
    bit started[NUM_WARPS];
    bit stopped[NUM_WARPS];
    pc_t pc[NUM_WARPS];
    int credits[NUM_WARPS];
    longint earliest[NUM_WARPS][$];
    fetch_instr_t injected[$];
    bit valid;
    bit valid_injected;
    bit valid_same_cycle;
    fetch_instr_t payload;
    int presented;
    pc_t same_cycle_pcs[$];

    function new(gzws_tb_random source, gzws_tb_log test_log);
      random = source;
      log = test_log;
      latency_min = 1;
      latency_max = 4;
      same_cycle = 1'b0;
      reset();
    endfunction

    function void reset();
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        started[warp] = 1'b0;
        stopped[warp] = 1'b0;
        pc[warp] = '0;
        credits[warp] = 0;
        earliest[warp].delete();
      end
      injected.delete();
      same_cycle_pcs.delete();
      valid = 1'b0;
      valid_injected = 1'b0;
      valid_same_cycle = 1'b0;
      payload = '0;
    endfunction

    function void inject(fetch_instr_t instr);
      injected.push_back(instr);
    endfunction

    function instr_t lookup(pc_t address);
      instr_t filler;
      if (address < pc_t'(code.size())) return code[address];
      filler = '0;
      filler.pc = address;
      filler.unit = UNIT_CTRL;
      filler.opcode = 8'hFF;
      return filler;
    endfunction

    function void drive(longint cycle);
      int first;
      valid = 1'b0;
      valid_injected = 1'b0;
      valid_same_cycle = 1'b0;
      // drawn in every cycle, so that an injected instruction does not shift the random
      // stream that the other models share
      first = random.range(0, NUM_WARPS - 1);
      if (injected.size() > 0) begin
        payload = injected.pop_front();
        valid = 1'b1;
        valid_injected = 1'b1;
        return;
      end
      for (int offset = 0; offset < NUM_WARPS; offset++) begin
        int warp;
        warp = (first + offset) % NUM_WARPS;
        if (started[warp] && !stopped[warp] && credits[warp] > 0 && earliest[warp].size() > 0 &&
            earliest[warp][0] <= cycle) begin
          valid = 1'b1;
          payload.warp = warp_t'(warp);
          payload.instr = lookup(pc[warp]);
          return;
        end
      end
    endfunction

    // With same_cycle set, a cycle in which drive presented nothing carries the next
    // instruction of the warp whose credit the block presents in that cycle.
    function void drive_credit(logic credit_valid, warp_t credit_warp);
      int warp;
      if (!same_cycle || valid || !credit_valid) return;
      warp = int'(credit_warp);
      if (!started[warp] || stopped[warp]) return;
      valid = 1'b1;
      valid_same_cycle = 1'b1;
      payload.warp = credit_warp;
      payload.instr = lookup(pc[warp]);
    endfunction

    function void observe(longint cycle, logic ctrl_valid, fetch_ctrl_t ctrl, logic credit_valid,
                          warp_t credit_warp);
      int warp;
      if (valid && !valid_injected && !valid_same_cycle) begin
        warp = int'(payload.warp);
        credits[warp]--;
        pc[warp]++;
        void'(earliest[warp].pop_front());
        presented++;
      end
      if (credit_valid) begin
        warp = int'(credit_warp);
        if (ctrl_valid && ctrl.warp == credit_warp)
          log.error($sformatf("credit and command of warp %0d in one cycle", warp));
        if (!started[warp]) log.error($sformatf("credit for warp %0d never started", warp));
        credits[warp]++;
        earliest[warp].push_back(cycle + longint'(random.range(latency_min, latency_max)));
        if (credits[warp] > IBUF_DEPTH)
          log.error($sformatf("warp %0d holds %0d fetch credits", warp, credits[warp]));
      end

      // the credit spent is the one just pushed, so the older credits keep their latency
      if (valid_same_cycle) begin
        warp = int'(payload.warp);
        if (!credit_valid || credit_warp != payload.warp)
          log.error($sformatf("warp %0d spent a credit that the port no longer presents", warp));
        else begin
          credits[warp]--;
          pc[warp]++;
          void'(earliest[warp].pop_back());
          presented++;
          same_cycle_pcs.push_back(payload.instr.pc);
        end
      end

      if (ctrl_valid) begin
        warp = int'(ctrl.warp);
        case (ctrl.cmd)
          FETCH_START, FETCH_REDIRECT: begin
            if (ctrl.cmd == FETCH_REDIRECT && (!started[warp] || stopped[warp]))
              log.error($sformatf("redirect of warp %0d that is not running", warp));
            started[warp] = 1'b1;
            stopped[warp] = 1'b0;
            pc[warp] = ctrl.pc;
            credits[warp] = IBUF_DEPTH;
            earliest[warp].delete();
            for (int credit = 0; credit < IBUF_DEPTH; credit++)
            earliest[warp].push_back(cycle + longint'(random.range(latency_min, latency_max)));
          end
          FETCH_STOP: begin
            stopped[warp] = 1'b1;
            credits[warp] = 0;
            earliest[warp].delete();
          end
          default: log.error($sformatf("fetch command %0d is not defined", ctrl.cmd));
        endcase
      end
    endfunction
  endclass

  // Records that the module reads are kept out of classes that hold handles, because the
  // generated C++ declares such records in the module's header, ahead of the handles' classes.
  class gzws_tb_records #(
      config_t CONFIG
  );
    typedef gzws_ref_types#(CONFIG)::writeback_t writeback_t;
    typedef gzws_ref_types#(CONFIG)::launch_beat_t launch_beat_t;

    typedef struct {
      writeback_t record;
      longint ready;
      bit injected;
    } pending_record_t;

    typedef struct {
      launch_beat_t beat;
      int launch_index;
      bit intruder;
      bit first_of_group;
    } launch_item_t;
  endclass

  class gzws_tb_unit #(
      config_t CONFIG
  );
    localparam int NUM_WARPS = CONFIG.num_warps;
    localparam int NUM_LANES = CONFIG.num_lanes;
    typedef gzws_ref_types#(CONFIG)::dispatch_t dispatch_t;
    typedef gzws_ref_types#(CONFIG)::writeback_t writeback_t;

    typedef gzws_tb_records#(CONFIG)::pending_record_t pending_record_t;

    gzws_tb_log log;
    int unit;
    int limit;
    int latency_min;
    int latency_max;
    int dispatch_stall;
    int writeback_stall;
    int interval;
    bit hold;
    gzws_tb_random random;
    pending_record_t pending[$];
    pending_record_t current;
    bit presenting;
    bit dispatch_ready;
    int outstanding;
    int outstanding_warp[NUM_WARPS];
    longint last_accept;
    data_t memory[int unsigned];
    bit memory_written[int unsigned];
    int taken_records;
    bit taken_now;
    pending_record_t taken_last;

    function new(int unit_index, gzws_tb_random source, gzws_tb_log test_log);
      unit = unit_index;
      random = source;
      log = test_log;
      limit = unit_credits(unit);
      latency_min = 1;
      latency_max = 6;
      dispatch_stall = 20;
      writeback_stall = 20;
      interval = 1;
      reset();
    endfunction

    function void reset();
      pending.delete();
      presenting = 1'b0;
      dispatch_ready = 1'b0;
      outstanding = 0;
      foreach (outstanding_warp[warp]) outstanding_warp[warp] = 0;
      last_accept = -1000;
      memory.delete();
      memory_written.delete();
      hold = 1'b0;
      taken_records = 0;
      taken_now = 1'b0;
    endfunction

    function void inject_record(writeback_t record);
      pending.push_front('{record: record, ready: 0, injected: 1'b1});
    endfunction

    function void drive(longint cycle);
      dispatch_ready = !hold && !random.percent(dispatch_stall) &&
          (cycle - last_accept >= longint'(interval));
      if (!presenting && pending.size() > 0 && (pending[0].injected || !random.percent(
              writeback_stall
          ))) begin
        int candidates[$];
        foreach (pending[index]) if (pending[index].ready <= cycle) candidates.push_back(index);
        if (candidates.size() > 0) begin
          int pick;
          pick = pending[0].injected ? 0 : candidates[random.range(0, candidates.size()-1)];
          current = pending[pick];
          pending.delete(pick);
          presenting = 1'b1;
        end
      end
    endfunction

    function writeback_t execute(dispatch_t subwarp);
      writeback_t record;
      record = '0;
      record.tag = subwarp.tag;
      record.lane_valid = subwarp.lane_valid;
      record.lane_row = subwarp.lane_row;
      record.write = subwarp.tag.dst_valid && !subwarp.tag.branch;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        data_t a;
        data_t b;
        data_t c;
        int thread;
        int unsigned address;
        if (!subwarp.lane_valid[lane]) continue;
        a = subwarp.operand[0][lane];
        b = subwarp.operand[1][lane];
        c = subwarp.operand[2][lane];
        thread = int'(subwarp.lane_row[lane]) * NUM_LANES + lane;
        case (unit)
          0: begin
            if (subwarp.tag.branch)
              record.taken[lane] = branch_condition(subwarp.opcode, a, b, subwarp.imm);
            else record.data[lane] = alu_result(subwarp.opcode, a, b, c, subwarp.imm, thread);
          end
          1: record.data[lane] = mul_result(subwarp.opcode, a, b, c);
          2: record.data[lane] = sfu_result(subwarp.opcode, a);
          default: begin
            address = (a + subwarp.imm) >> 2;
            if (subwarp.opcode == 8'h00)
              record.data[lane] = memory.exists(address) ? memory[address] : '0;
            else if (subwarp.opcode == 8'h01) begin
              memory[address] = b;
              memory_written[address] = 1'b1;
            end
          end
        endcase
      end
      return record;
    endfunction

    function void observe(longint cycle, logic valid, dispatch_t subwarp, logic record_ready);
      taken_now = presenting && record_ready;
      if (presenting && record_ready) begin
        presenting = 1'b0;
        taken_records++;
        taken_last = current;
        if (!current.injected) begin
          outstanding--;
          outstanding_warp[current.record.tag.warp]--;
        end
      end
      if (valid && dispatch_ready) begin
        pending.push_back('{record: execute(subwarp),
                          ready: cycle + longint'(random.range(latency_min, latency_max)),
                          injected: 1'b0});
        outstanding++;
        outstanding_warp[subwarp.tag.warp]++;
        last_accept = cycle;
        if (outstanding > limit)
          log.error($sformatf(
                    "unit %0d holds %0d sub-warps, above its limit of %0d", unit, outstanding, limit
                    ));
      end
    endfunction
  endclass

  class gzws_tb_launch #(
      config_t CONFIG
  );
    localparam int NUM_WARPS = CONFIG.num_warps;
    localparam int NUM_LANES = CONFIG.num_lanes;
    localparam int NUM_REGS = CONFIG.num_regs;
    localparam int ROWS = CONFIG.warp_width / CONFIG.num_lanes;
    localparam int THREAD_COUNT_W = gzws_ref_types#(CONFIG)::THREAD_COUNT_W;
    localparam int WG_SIZE_W = gzws_ref_types#(CONFIG)::WG_SIZE_W;
    typedef gzws_ref_types#(CONFIG)::warp_t warp_t;
    typedef gzws_ref_types#(CONFIG)::reg_t reg_t;
    typedef gzws_ref_types#(CONFIG)::row_t row_t;
    typedef gzws_ref_types#(CONFIG)::launch_beat_t launch_beat_t;

    typedef gzws_tb_records#(CONFIG)::launch_item_t launch_item_t;

    launch_item_t items[$];
    launch_item_t current;
    bit valid;
    bit no_gap;
    bit hold_headers;
    int gap_percent;
    int busy[NUM_WARPS];
    int headers_taken;
    gzws_tb_random random;

    function new(gzws_tb_random source);
      random = source;
      gap_percent = 10;
      reset();
    endfunction

    function void reset();
      items.delete();
      valid = 1'b0;
      no_gap = 1'b0;
      hold_headers = 1'b0;
      headers_taken = 0;
      foreach (busy[index]) busy[index] = 0;
    endfunction

    static function launch_beat_t header(pc_t pc, int thread_count, int workgroup,
                                         int workgroup_size, bit last);
      launch_beat_t beat;
      beat = '0;
      beat.header = 1'b1;
      beat.last = last;
      beat.header_fields.pc = pc;
      beat.header_fields.thread_count = THREAD_COUNT_W'(thread_count);
      beat.header_fields.workgroup = warp_t'(workgroup);
      beat.header_fields.workgroup_size = WG_SIZE_W'(workgroup_size);
      return beat;
    endfunction

    static function void launch_beats(gzws_ref_launch#(CONFIG) launch, int launch_index,
                                      bit intruder, bit first_of_group, ref launch_item_t beats[$]);
      int register_count;
      int written;
      register_count = 0;
      foreach (launch.init_valid[register_index])
      if (launch.init_valid[register_index]) register_count++;
      beats.delete();
      beats.push_back('{
                      beat:
                      header
                      (
                          launch.pc,
                          launch.thread_count,
                          launch.workgroup,
                          launch.workgroup_size,
                          register_count
                          == 0
                      ),
                      launch_index: launch_index, intruder: intruder,
                      first_of_group: first_of_group});
      written = 0;
      for (int register_index = 0; register_index < NUM_REGS; register_index++) begin
        if (!launch.init_valid[register_index]) continue;
        written++;
        for (int row = 0; row < ROWS; row++) begin
          launch_beat_t beat;
          beat = '0;
          beat.last = written == register_count && row == ROWS - 1;
          beat.register_fields.register_index = reg_t'(register_index);
          beat.register_fields.row = row_t'(row);
          for (int lane = 0; lane < NUM_LANES; lane++)
          beat.register_fields.data[lane] = launch.init_value[register_index][row*NUM_LANES+lane];
          beats.push_back('{beat: beat, launch_index: -1, intruder: intruder,
                          first_of_group: 1'b0});
        end
      end
    endfunction

    // interleave puts the first header of the next workgroup inside a partly launched one
    function int enqueue(gzws_ref_model#(CONFIG) model, bit interleave);
      int intruders;
      launch_item_t beats[$];
      intruders = 0;
      foreach (model.launches[index]) begin
        gzws_ref_launch #(CONFIG) launch;
        int size;
        launch = model.launches[index];
        size   = launch.workgroup_size;
        launch_beats(launch, index, 1'b0, index % size == 0, beats);
        foreach (beats[item]) items.push_back(beats[item]);
        if (interleave && size > 1 && index % size == 0 && index + size < model.launches.size()) begin
          launch_beats(model.launches[index+size], index + size, 1'b1, 1'b0, beats);
          foreach (beats[item]) items.push_back(beats[item]);
          intruders++;
        end
      end
      return intruders;
    endfunction

    function void drive(longint cycle);
      if (valid || items.size() == 0) return;
      if (hold_headers && items[0].beat.header) return;
      if (!no_gap && random.percent(gap_percent)) return;
      if (items[0].beat.header && items[0].first_of_group && !items[0].intruder &&
          busy[items[0].beat.header_fields.workgroup] > 0)
        return;
      current = items.pop_front();
      valid   = 1'b1;
      no_gap  = 1'b0;
      if (current.beat.header && current.first_of_group && !current.intruder)
        busy[current.beat.header_fields.workgroup] += int'(current.beat.header_fields.workgroup_size);
    endfunction

    function void observe(logic ready);
      if (valid && ready) begin
        valid = 1'b0;
        if (current.beat.header) headers_taken++;
      end
    endfunction

    function void release_workgroup(warp_t workgroup);
      if (busy[workgroup] > 0) busy[workgroup]--;
    endfunction

    function bit idle();
      return !valid && items.size() == 0;
    endfunction
  endclass

  class gzws_tb_checker #(
      config_t CONFIG
  );
    localparam int NUM_WARPS = CONFIG.num_warps;
    localparam int NUM_LANES = CONFIG.num_lanes;
    typedef gzws_ref_types#(CONFIG)::lanes_t lanes_t;
    typedef gzws_ref_types#(CONFIG)::lane_rows_t lane_rows_t;
    typedef gzws_ref_types#(CONFIG)::fetch_ctrl_t fetch_ctrl_t;
    typedef gzws_ref_types#(CONFIG)::dispatch_t dispatch_t;
    typedef gzws_ref_types#(CONFIG)::done_t done_t;

    gzws_tb_log log;
    gzws_ref_model #(CONFIG) model;
    int slot_launch[NUM_WARPS];
    int launch_slot[$];
    int next_start;
    int exec_pointer[$];
    int lsu_pointer[$];
    int lsu_order[$][$];
    int redirect_pointer[$];
    bit done_seen[$];
    int done_count;
    int dispatched;
    longint first_dispatch;
    longint last_dispatch;
    int search_window;
    longint last_progress[$];
    bit stopped[$];
    bit wait_reported[$];
    int dispatched_after_stop;
    longint longest_wait;

    function new(gzws_ref_model#(CONFIG) reference_model, gzws_tb_log test_log);
      model = reference_model;
      log = test_log;
      search_window = 64;
      reset();
    endfunction

    function void reset();
      foreach (slot_launch[slot]) slot_launch[slot] = -1;
      next_start = 0;
      done_count = 0;
      dispatched = 0;
      first_dispatch = -1;
      last_dispatch = -1;
      launch_slot.delete();
      exec_pointer.delete();
      lsu_pointer.delete();
      lsu_order.delete();
      redirect_pointer.delete();
      done_seen.delete();
      last_progress.delete();
      stopped.delete();
      wait_reported.delete();
      dispatched_after_stop = 0;
      longest_wait = 0;
      foreach (model.warps[index]) begin
        int order[$];
        launch_slot.push_back(-1);
        last_progress.push_back(0);
        stopped.push_back(1'b0);
        wait_reported.push_back(1'b0);
        exec_pointer.push_back(0);
        lsu_pointer.push_back(0);
        redirect_pointer.push_back(0);
        done_seen.push_back(1'b0);
        foreach (model.warps[index].exec[serial]) begin
          model.warps[index].exec[serial].remaining = model.warps[index].exec[serial].subwarps.size();
          foreach (model.warps[index].exec[serial].subwarps[subwarp]) begin
            model.warps[index].exec[serial].subwarps[subwarp].seen = 1'b0;
            if (model.warps[index].exec[serial].instr.unit == UNIT_LSU)
              order.push_back(serial * 1024 + subwarp);
          end
        end
        lsu_order.push_back(order);
      end
    endfunction

    function void on_command(fetch_ctrl_t ctrl);
      int slot;
      int launch_index;
      slot = int'(ctrl.warp);
      launch_index = slot_launch[slot];
      case (ctrl.cmd)
        FETCH_START: begin
          if (launch_index >= 0) begin
            log.error($sformatf("START of warp %0d that still runs launch %0d", slot, launch_index
                      ));
            return;
          end
          if (next_start >= model.warps.size()) begin
            log.error($sformatf("START of warp %0d without a launch", slot));
            return;
          end
          launch_index = next_start++;
          slot_launch[slot] = launch_index;
          launch_slot[launch_index] = slot;
          last_progress[launch_index] = log.cycle;
          if (ctrl.pc != model.launches[launch_index].pc)
            log.error($sformatf(
                      "START of launch %0d at pc %0d, expected %0d",
                      launch_index,
                      ctrl.pc,
                      model.launches[launch_index].pc
                      ));
        end
        FETCH_REDIRECT: begin
          int pointer;
          if (launch_index < 0) begin
            log.error($sformatf("REDIRECT of idle warp %0d", slot));
            return;
          end
          pointer = redirect_pointer[launch_index];
          while (pointer < model.warps[launch_index].redirects.size() &&
                 model.warps[launch_index].redirects[pointer] != ctrl.pc)
          pointer++;
          if (pointer >= model.warps[launch_index].redirects.size())
            log.error($sformatf(
                      "REDIRECT of launch %0d to pc %0d is not in its trace", launch_index, ctrl.pc
                      ));
          else redirect_pointer[launch_index] = pointer + 1;
        end
        FETCH_STOP: if (launch_index >= 0) stopped[launch_index] = 1'b1;
        default: ;
      endcase
    endfunction

    // cycles a started warp with sub-warps still to come has gone without a dispatch
    function void check_waits(longint cycle, int limit);
      foreach (launch_slot[launch_index]) begin
        longint waited;
        if (launch_slot[launch_index] < 0 || done_seen[launch_index] ||
            exec_pointer[launch_index] >= model.warps[launch_index].exec.size())
          continue;
        waited = cycle - last_progress[launch_index];
        if (waited > longest_wait) longest_wait = waited;
        if (limit > 0 && waited > longint'(limit) && !wait_reported[launch_index]) begin
          wait_reported[launch_index] = 1'b1;
          log.error($sformatf(
                    "launch %0d (warp %0d) has waited %0d cycles for a dispatch at pc %0d",
                    launch_index,
                    launch_slot[launch_index],
                    waited,
                    model.warps[launch_index].exec[exec_pointer[launch_index]].instr.pc
                    ));
        end
      end
    endfunction

    function string lanes_text(lanes_t lane_valid, lane_rows_t lane_row);
      string text;
      text = $sformatf("valid %h rows", lane_valid);
      for (int lane = NUM_LANES - 1; lane >= 0; lane--)
      text = {text, $sformatf(" %0d", lane_row[lane])};
      return text;
    endfunction

    function void on_dispatch(longint cycle, int unit, dispatch_t subwarp);
      int slot;
      int launch_index;
      gzws_ref_warp #(CONFIG) warp;
      gzws_ref_instance #(CONFIG) occurrence;
      gzws_ref_subwarp #(CONFIG) expected;
      int expected_index;
      int shape_instance;
      int shape_index;
      int last;
      bit expected_branch;

      dispatched++;
      if (first_dispatch < 0) first_dispatch = cycle;
      last_dispatch = cycle;
      slot = int'(subwarp.tag.warp);
      launch_index = slot_launch[slot];
      if (launch_index < 0) begin
        log.error($sformatf("unit %0d: sub-warp of idle warp %0d at pc %0d", unit, slot, subwarp.pc
                  ));
        return;
      end
      warp = model.warps[launch_index];
      last_progress[launch_index] = cycle;
      if (stopped[launch_index]) dispatched_after_stop++;

      // oldest outstanding occurrence of this pc, exact match first
      occurrence = null;
      shape_instance = -1;
      shape_index = -1;
      last = exec_pointer[launch_index] + search_window;
      if (last > warp.exec.size()) last = warp.exec.size();
      for (
          int serial = exec_pointer[launch_index]; serial < last && occurrence == null; serial++
      ) begin
        if (warp.exec[serial].remaining == 0 || warp.exec[serial].instr.pc != subwarp.pc) continue;
        foreach (warp.exec[serial].subwarps[index]) begin
          gzws_ref_subwarp #(CONFIG) candidate;
          candidate = warp.exec[serial].subwarps[index];
          if (candidate.seen || candidate.lane_valid != subwarp.lane_valid ||
              candidate.lane_row != subwarp.lane_row)
            continue;
          if (shape_instance < 0) begin
            shape_instance = serial;
            shape_index = index;
          end
          if (candidate.operand == subwarp.operand) begin
            occurrence = warp.exec[serial];
            expected = candidate;
            expected_index = index;
            break;
          end
        end
      end
      if (occurrence == null && shape_instance >= 0) begin
        occurrence = warp.exec[shape_instance];
        expected = occurrence.subwarps[shape_index];
        expected_index = shape_index;
      end
      if (occurrence == null) begin
        log.error($sformatf(
                  "unit %0d: launch %0d (warp %0d) pc %0d %s matches no expected sub-warp",
                  unit,
                  launch_index,
                  slot,
                  subwarp.pc,
                  lanes_text(
                      subwarp.lane_valid, subwarp.lane_row
                  )
                  ));
        return;
      end

      // fields
      if (int'(occurrence.instr.unit) != unit)
        log.error($sformatf(
                  "launch %0d pc %0d: dispatched to unit %0d, expected %0d",
                  launch_index,
                  subwarp.pc,
                  unit,
                  occurrence.instr.unit
                  ));
      if (subwarp.opcode != occurrence.instr.opcode || subwarp.imm != occurrence.instr.imm)
        log.error($sformatf(
                  "launch %0d pc %0d: opcode %h imm %h, expected %h %h",
                  launch_index,
                  subwarp.pc,
                  subwarp.opcode,
                  subwarp.imm,
                  occurrence.instr.opcode,
                  occurrence.instr.imm
                  ));
      expected_branch = model.is_branch(occurrence.instr);
      if (subwarp.tag.dst_valid != (occurrence.instr.dst_valid && !expected_branch) ||
          subwarp.tag.branch != expected_branch ||
          (subwarp.tag.dst_valid && subwarp.tag.dst_reg != occurrence.instr.dst_reg))
        log.error($sformatf(
                  "launch %0d pc %0d: tag %p does not match the instruction",
                  launch_index,
                  subwarp.pc,
                  subwarp.tag
                  ));
      for (int source = 0; source < NUM_SOURCES; source++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (subwarp.operand[source][lane] != expected.operand[source][lane])
            log.error($sformatf(
                      "launch %0d (warp %0d) pc %0d row %0d lane %0d source %0d: operand %h, expected %h",
                      launch_index,
                      slot,
                      subwarp.pc,
                      subwarp.lane_row[lane],
                      lane,
                      source,
                      subwarp.operand[source][lane],
                      expected.operand[source][lane]
                      ));
        end
      end

      // per-warp LSU order
      if (unit == int'(UNIT_LSU)) begin
        int pointer;
        pointer = lsu_pointer[launch_index];
        if (pointer >= lsu_order[launch_index].size() ||
            lsu_order[launch_index][pointer] != occurrence.serial * 1024 + expected_index)
          log.error($sformatf(
                    "launch %0d pc %0d: LSU sub-warp %0d of instruction %0d out of code order",
                    launch_index,
                    subwarp.pc,
                    expected_index,
                    occurrence.serial
                    ));
        lsu_pointer[launch_index] = pointer + 1;
      end

      expected.seen = 1'b1;
      occurrence.remaining--;
      while (exec_pointer[launch_index] < warp.exec.size() && warp.exec[exec_pointer[launch_index]].remaining == 0)
      exec_pointer[launch_index]++;
    endfunction

    function void on_done(done_t done, int outstanding);
      int slot;
      int launch_index;
      gzws_ref_warp #(CONFIG) warp;
      slot = int'(done.warp);
      launch_index = slot_launch[slot];
      if (launch_index < 0) begin
        log.error($sformatf("done for idle warp %0d", slot));
        return;
      end
      warp = model.warps[launch_index];
      if (done.trapped != (warp.state == WARP_TRAPPED))
        log.error($sformatf(
                  "launch %0d (warp %0d) done with trapped %0d, expected %0d",
                  launch_index,
                  slot,
                  done.trapped,
                  warp.state == WARP_TRAPPED
                  ));
      if (int'(done.workgroup) != warp.launch.workgroup)
        log.error($sformatf(
                  "launch %0d done with workgroup %0d, expected %0d",
                  launch_index,
                  done.workgroup,
                  warp.launch.workgroup
                  ));
      if (exec_pointer[launch_index] != warp.exec.size())
        log.error($sformatf(
                  "launch %0d (warp %0d) done before instruction %0d (pc %0d) was dispatched",
                  launch_index,
                  slot,
                  exec_pointer[launch_index],
                  warp.exec[exec_pointer[launch_index]].instr.pc
                  ));
      if (outstanding != 0)
        log.error($sformatf(
                  "launch %0d (warp %0d) done with %0d records outstanding",
                  launch_index,
                  slot,
                  outstanding
                  ));
      done_seen[launch_index] = 1'b1;
      done_count++;
      slot_launch[slot] = -1;
    endfunction

    function bit finished();
      return done_count == model.warps.size();
    endfunction

    function bit all_dispatched(int slot);
      int launch_index;
      launch_index = slot_launch[slot];
      return launch_index >= 0 && exec_pointer[launch_index] == model.warps[launch_index].exec.size();
    endfunction
  endclass

endpackage
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
