// records are checked whole and the knobs are set from outside, so parts go unread
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
// the model updates its state in order within one edge, as a testbench process
/* verilator lint_off BLKSEQ */
module gzws_lsu_mem_model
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
) (
    input logic clk,
    input logic rst_n,

    input  logic         mem_request_valid,
    output logic         mem_request_ready,
    input  mem_request_t mem_request,

    output logic          mem_response_valid,
    input  logic          mem_response_ready,
    output mem_response_t mem_response
);

  // knobs
  int latency_min = 100;
  int latency_max = 300;
  int short_percent = 10;
  int request_ready_percent = 100;
  int read_error_percent = 0;
  int write_error_percent = 0;
  bit reorder = 1'b1;
  int seed = 1;

  // Read responses of one line wait, however late, until the test releases them, and a
  // released response then goes ahead of every other due response.
  bit hold_valid;
  bit hold_released;
  int unsigned hold_line;

  // counts and findings, read by the testbench
  int unsigned reads_total;
  int unsigned writes_total;
  int unsigned responses_total;
  int unsigned read_errors_total;
  int unsigned write_errors_total;
  int unsigned injected_total;
  int writes_outstanding_max;
  int unsigned violations;
  string first_violation;
  longint cycle;

  typedef struct {
    mem_response_t response;
    longint due;
    int unsigned line;
    bit injected;
  } pending_t;

  logic [DATA_W-1:0] words[int unsigned];
  int unsigned line_reads[int unsigned];
  pending_t pending[$];
  pending_t current;
  bit presenting;
  bit read_outstanding[NUM_MSHRS];
  int unsigned read_line[NUM_MSHRS];
  int writes_outstanding;
  bit request_waiting;
  mem_request_t request_held;
  bit inject_read;
  int inject_read_mshr = -1;
  bit inject_acknowledge;
  int unsigned read_error_lines[$];
  longint read_error_cycles[$];
  int unsigned random_state;
  int unsigned seeded_with;
  bit seeded;

  // memory contents, by byte address
  function automatic void load_word(int unsigned byte_address, logic [31:0] value);
    words[byte_address >> 2] = value;
  endfunction

  function automatic logic [31:0] peek_word(int unsigned byte_address);
    if (words.exists(byte_address >> 2)) return words[byte_address>>2];
    return '0;
  endfunction

  function automatic void clear();
    words.delete();
    line_reads.delete();
    reads_total = 0;
    writes_total = 0;
  endfunction

  // word addresses (byte address / 4) that hold a written value
  function automatic void written_words(ref int unsigned addresses[$]);
    addresses.delete();
    foreach (words[address]) addresses.push_back(address);
  endfunction

  // line reads, for the merging target
  function automatic int unsigned reads_of_line(int unsigned line);
    if (line_reads.exists(line)) return line_reads[line];
    return 0;
  endfunction

  function automatic void clear_line_reads();
    line_reads.delete();
  endfunction

  function automatic int reads_outstanding();
    int count = 0;
    foreach (read_outstanding[index]) count += int'(read_outstanding[index]);
    return count;
  endfunction

  function automatic bit idle();
    return pending.size() == 0 && !presenting && !inject_read && !inject_acknowledge;
  endfunction

  // protocol faults on request: a read response for an identifier with no read outstanding,
  // and an acknowledge while no write is outstanding
  function automatic void inject_stray_read(int mshr = -1);
    inject_read = 1'b1;
    inject_read_mshr = mshr;
  endfunction

  function automatic void inject_stray_acknowledge();
    inject_acknowledge = 1'b1;
  endfunction

  // lines answered with a read error, oldest first, with the cycle of the handshake
  function automatic bit take_read_error(output int unsigned line, output longint at_cycle);
    if (read_error_lines.size() == 0) return 1'b0;
    line = read_error_lines.pop_front();
    at_cycle = read_error_cycles.pop_front();
    return 1'b1;
  endfunction

  // xorshift, kept apart from the testbench's own random stream
  function automatic int unsigned next_random();
    if (!seeded || seeded_with != seed) begin
      seeded = 1'b1;
      seeded_with = seed;
      random_state = seed ^ 32'h9e37_79b9;
      if (random_state == 0) random_state = 32'h1;
    end
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int random_range(int low, int high);
    if (high <= low) return low;
    return low + int'(next_random() % unsigned'(high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(next_random() % 100) < percent;
  endfunction

  function automatic lane_data_t random_line_data();
    lane_data_t data;
    for (int word = 0; word < NUM_LANES; word++) data[word] = next_random();
    return data;
  endfunction

  function automatic void violation(string message);
    violations++;
    if (violations == 1) first_violation = message;
    if (violations <= 20) $display("ERROR memory model, cycle %0d: %s", cycle, message);
  endfunction

  function automatic int latency();
    if (chance(short_percent)) return random_range(1, 8);
    return random_range(latency_min, latency_max);
  endfunction

  // performed at acceptance, so requests to one line take effect in acceptance order
  function automatic void accept(mem_request_t request);
    pending_t entry;
    int unsigned line = int'(request.line);
    entry.line = line;
    entry.injected = 1'b0;
    entry.due = cycle + longint'(latency()) - 1;
    entry.response.write = request.write;
    if (request.write) begin
      if (request.mshr != '0) violation($sformatf("write to line 0x%0h with mshr %0d", line, request.mshr));
      if (request.word_mask == '0) violation($sformatf("write to line 0x%0h with no word", line));
      for (int word = 0; word < NUM_LANES; word++)
        if (request.word_mask[word]) words[line*NUM_LANES+word] = request.data[word];
      writes_total++;
      writes_outstanding++;
      if (writes_outstanding > writes_outstanding_max) writes_outstanding_max = writes_outstanding;
      if (writes_outstanding > WRITES_OUTSTANDING_MAX)
        violation($sformatf("%0d writes outstanding", writes_outstanding));
      entry.response.mshr = mshr_t'(next_random());
      entry.response.error = chance(write_error_percent);
      entry.response.data = random_line_data();
    end else begin
      if (request.word_mask != '0 || request.data != '0)
        violation($sformatf("read of line 0x%0h with a word mask or data", line));
      if (read_outstanding[request.mshr])
        violation($sformatf("read of line 0x%0h with mshr %0d, whose read of line 0x%0h is outstanding",
                            line, request.mshr, read_line[request.mshr]));
      foreach (read_outstanding[index])
        if (read_outstanding[index] && read_line[index] == line)
          violation($sformatf("second read of line 0x%0h while mshr %0d reads it", line, index));
      read_outstanding[request.mshr] = 1'b1;
      read_line[request.mshr] = line;
      reads_total++;
      if (line_reads.exists(line)) line_reads[line]++;
      else line_reads[line] = 1;
      entry.response.mshr = request.mshr;
      entry.response.error = chance(read_error_percent);
      entry.response.data = '0;
      for (int word = 0; word < NUM_LANES; word++)
        entry.response.data[word] = words.exists(line * NUM_LANES + word) ? words[line*NUM_LANES+word] : '0;
      if (entry.response.error) entry.response.data = random_line_data();
    end
    pending.push_back(entry);
  endfunction

  function automatic void hold_reads(int unsigned line);
    hold_valid = 1'b1;
    hold_released = 1'b0;
    hold_line = line;
  endfunction

  function automatic void release_reads();
    hold_valid = 1'b0;
    hold_released = 1'b1;
  endfunction

  function automatic bit held(pending_t entry);
    return !entry.injected && !entry.response.write && entry.line == hold_line;
  endfunction

  function automatic int oldest_unheld();
    foreach (pending[index]) if (!(hold_valid && held(pending[index]))) return index;
    return -1;
  endfunction

  // the next response: an injected one first, then any due one (the oldest unless reorder)
  function automatic bit pick(output pending_t chosen);
    int due_indices[$];
    if (inject_read) begin
      int start = random_range(0, NUM_MSHRS - 1);
      if (inject_read_mshr >= 0) start = inject_read_mshr;
      for (int step = 0; step < NUM_MSHRS; step++) begin
        int index = (start + step) % NUM_MSHRS;
        if (!read_outstanding[index]) begin
          chosen.injected = 1'b1;
          chosen.line = 0;
          chosen.due = cycle;
          chosen.response.write = 1'b0;
          chosen.response.mshr = mshr_t'(index);
          chosen.response.error = 1'b0;
          chosen.response.data = random_line_data();
          inject_read = 1'b0;
          return 1'b1;
        end
      end
    end
    if (inject_acknowledge && writes_outstanding == 0) begin
      chosen.injected = 1'b1;
      chosen.line = 0;
      chosen.due = cycle;
      chosen.response.write = 1'b1;
      chosen.response.mshr = mshr_t'(next_random());
      chosen.response.error = 1'b0;
      chosen.response.data = random_line_data();
      inject_acknowledge = 1'b0;
      return 1'b1;
    end
    if (hold_released)
      foreach (pending[index])
      if (held(pending[index]) && pending[index].due <= cycle) begin
        chosen = pending[index];
        pending.delete(index);
        hold_released = 1'b0;
        return 1'b1;
      end
    foreach (pending[index])
    if (pending[index].due <= cycle && !(hold_valid && held(pending[index])))
      due_indices.push_back(index);
    if (due_indices.size() == 0) return 1'b0;
    if (!reorder && due_indices[0] != oldest_unheld()) return 1'b0;
    begin
      int index = reorder ? due_indices[random_range(0, due_indices.size() - 1)] : due_indices[0];
      chosen = pending[index];
      pending.delete(index);
    end
    return 1'b1;
  endfunction

  // a violation fails the run in the last final block, whichever testbench holds the model
  initial gzws_run_end_pkg::parties++;

  final begin
    if (violations != 0)
      gzws_run_end_pkg::fail($sformatf("%m: %0d memory-side violations, the first: %s", violations,
                                       first_violation));
    gzws_run_end_pkg::close();
  end

  // sampled at clock edges only, because the unit's own reset acts at the same instant as ours
  always @(posedge clk) if (!rst_n && mem_request_valid) violation("mem_request_valid high in reset");

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_t chosen;
      pending.delete();
      request_waiting = 1'b0;
      writes_outstanding = 0;
      foreach (read_outstanding[index]) read_outstanding[index] = 1'b0;

      // a stray read requested in reset is presented from reset on, to meet its first cycle
      if (!(presenting && current.injected)) presenting = 1'b0;
      inject_acknowledge = 1'b0;
      if (!presenting && inject_read && pick(chosen)) begin
        current = chosen;
        presenting = 1'b1;
      end
      mem_request_ready <= 1'b0;
      mem_response_valid <= presenting;
      mem_response <= presenting ? current.response : '0;
    end else begin
      pending_t chosen;
      cycle++;

      // response taken
      if (presenting && mem_response_ready) begin
        presenting = 1'b0;
        responses_total++;
        if (current.injected) injected_total++;
        else if (current.response.write) begin
          writes_outstanding--;
          if (current.response.error) write_errors_total++;
        end else begin
          read_outstanding[current.response.mshr] = 1'b0;
          if (current.response.error) begin
            read_errors_total++;
            read_error_lines.push_back(current.line);
            read_error_cycles.push_back(cycle);
          end
        end
      end

      // request held, then taken
      if (request_waiting && (!mem_request_valid || mem_request != request_held))
        violation("mem_request dropped or changed before it was taken");
      if (mem_request_valid && mem_request_ready) accept(mem_request);
      request_waiting = mem_request_valid && !mem_request_ready;
      request_held = mem_request;

      // next response
      if (!presenting && pick(chosen)) begin
        current = chosen;
        presenting = 1'b1;
      end
      mem_response_valid <= presenting;
      mem_response <= presenting ? current.response : '0;

      // injections hold requests back, so no new read or write can meet the stray response
      mem_request_ready <= !inject_read && !inject_acknowledge && !(presenting && current.injected) &&
          chance(request_ready_percent);
    end
  end

endmodule
