// the model is a package of classes, named after its file
/* verilator lint_off DECLFILENAME */
// class members are read through handles, which the unused-signal lint does not follow
/* verilator lint_off UNUSEDSIGNAL */
package gzws_lsu_ref_model;

  typedef enum int {
    REF_LOAD    = 0,
    REF_STORE   = 1,
    REF_ILLEGAL = 2
  } ref_op_e;

  // identity of a record: tag, lane_valid and lane_row, zero-extended
  typedef logic [255:0] identity_t;

  // A word as one store left it. Lanes of one store that met on the word give several
  // candidates, and the first value read back settles it, so later reads must agree.
  class gzws_lsu_ref_word;
    logic [31:0] values[$];

    function new(logic [31:0] value);
      values.push_back(value);
    endfunction

    function bit allows(logic [31:0] value);
      foreach (values[index]) if (values[index] == value) return 1'b1;
      return 1'b0;
    endfunction

    function void add(logic [31:0] value);
      if (!allows(value)) values.push_back(value);
    endfunction

    function void settle(logic [31:0] value);
      values.delete();
      values.push_back(value);
    endfunction

    function string text();
      string result = "";
      foreach (values[index])
        result = {result, index == 0 ? "" : " or ", $sformatf("0x%08h", values[index])};
      return result;
    endfunction
  endclass

  class gzws_lsu_ref_subwarp;
    longint order;
    longint accept_cycle;
    identity_t identity;
    ref_op_e op;
    bit write;
    bit lane_valid[];
    int unsigned address[];
    gzws_lsu_ref_word expected[];
    bit zero_allowed[];
    int unsigned lines[$];
  endclass

  class gzws_lsu_ref_model;
    int num_lanes;
    int line_shift;
    gzws_lsu_ref_word shadow[int unsigned];
    gzws_lsu_ref_subwarp in_flight[$];

    // values each word has held since the last checkpoint, for a reset that loses stores
    logic [31:0] history[int unsigned][$];

    longint accepted;
    longint returned;
    int unsigned loads;
    int unsigned stores;
    int unsigned illegals;
    int unsigned accesses;
    int unsigned load_accesses;
    int unsigned store_accesses;
    longint last_latency;
    longint last_order;
    string errors[$];

    function new(int lanes);
      num_lanes  = lanes;
      line_shift = 2 + $clog2(lanes);
    endfunction

    function int unsigned line_of(int unsigned byte_address);
      return byte_address >> line_shift;
    endfunction

    function void report(string message);
      errors.push_back(message);
    endfunction

    function gzws_lsu_ref_word word_at(int unsigned word_address);
      if (!shadow.exists(word_address)) shadow[word_address] = new(32'h0);
      return shadow[word_address];
    endfunction

    // memory contents ahead of traffic, or written behind the unit
    function void load_word(int unsigned byte_address, logic [31:0] value);
      gzws_lsu_ref_word word = new(value);
      int unsigned word_address = byte_address >> 2;
      shadow[word_address] = word;
      if (history.exists(word_address)) history[word_address].push_back(value);
    endfunction

    // a sub-warp taken by dispatch takes effect at once, in acceptance order
    function void accept(longint cycle, identity_t identity, ref_op_e op, bit dst_valid,
                         bit lane_valid[], int unsigned address[], logic [31:0] store_data[]);
      gzws_lsu_ref_subwarp entry = new();
      entry.order = accepted++;
      entry.accept_cycle = cycle;
      entry.identity = identity;
      entry.op = op;
      entry.write = (op == REF_STORE) ? 1'b0 : dst_valid;
      entry.lane_valid = lane_valid;
      entry.address = address;
      entry.expected = new[num_lanes];
      entry.zero_allowed = new[num_lanes];

      case (op)
        REF_LOAD:    loads++;
        REF_STORE:   stores++;
        REF_ILLEGAL: illegals++;
        default:     ;
      endcase

      // line accesses in the order of their leading lanes
      if (op != REF_ILLEGAL)
        for (int lane = 0; lane < num_lanes; lane++) begin
          bit seen = 1'b0;
          if (!lane_valid[lane]) continue;
          foreach (entry.lines[index]) if (entry.lines[index] == line_of(address[lane])) seen = 1'b1;
          if (!seen) entry.lines.push_back(line_of(address[lane]));
        end
      accesses += entry.lines.size();
      if (op == REF_LOAD) load_accesses += entry.lines.size();
      if (op == REF_STORE) store_accesses += entry.lines.size();

      if (op == REF_LOAD)
        for (int lane = 0; lane < num_lanes; lane++)
        if (lane_valid[lane]) entry.expected[lane] = word_at(address[lane] >> 2);

      // lanes that meet on one word leave one word with each of their values as a candidate
      if (op == REF_STORE) begin
        gzws_lsu_ref_word written[int unsigned];
        for (int lane = 0; lane < num_lanes; lane++) begin
          int unsigned word_address = address[lane] >> 2;
          gzws_lsu_ref_word previous;
          if (!lane_valid[lane]) continue;
          previous = word_at(word_address);
          if (!history.exists(word_address))
            foreach (previous.values[index]) history[word_address].push_back(previous.values[index]);
          if (written.exists(word_address)) written[word_address].add(store_data[lane]);
          else written[word_address] = new(store_data[lane]);
          history[word_address].push_back(store_data[lane]);
        end
        foreach (written[word_address]) shadow[word_address] = written[word_address];
      end
      in_flight.push_back(entry);
    endfunction

    // every load in flight with a lane on a line whose read failed may see zero in that lane
    function void read_error(int unsigned line);
      foreach (in_flight[index]) begin
        gzws_lsu_ref_subwarp entry = in_flight[index];
        if (entry.op != REF_LOAD) continue;
        for (int lane = 0; lane < num_lanes; lane++)
        if (entry.lane_valid[lane] && line_of(entry.address[lane]) == line)
          entry.zero_allowed[lane] = 1'b1;
      end
    endfunction

    function string mismatch(gzws_lsu_ref_subwarp entry, bit write, logic [31:0] data[]);
      if (write != entry.write)
        return $sformatf("write bit %0d, expected %0d", write, entry.write);
      for (int lane = 0; lane < num_lanes; lane++) begin
        if (!entry.lane_valid[lane] || entry.op != REF_LOAD) begin
          if (data[lane] != 0)
            return $sformatf("lane %0d data 0x%08h, expected zero", lane, data[lane]);
        end else if (!entry.expected[lane].allows(data[lane]) &&
                     !(entry.zero_allowed[lane] && data[lane] == 0)) begin
          return $sformatf("lane %0d (address 0x%08h) data 0x%08h, expected %s%s", lane,
                           entry.address[lane], data[lane], entry.expected[lane].text(),
                           entry.zero_allowed[lane] ? " or zero after a read error" : "");
        end
      end
      return "";
    endfunction

    // A record returns in any order. It is matched to the oldest sub-warp in flight of the same
    // identity whose expected record it equals, because sub-warps of equal identity can only
    // differ in their data.
    function void check_record(longint cycle, identity_t identity, bit write, logic [31:0] data[],
                               bit taken_clear);
      int first = -1;
      string first_reason;
      returned++;
      if (!taken_clear) report("record with a taken bit set");
      foreach (in_flight[index]) begin
        string reason;
        if (in_flight[index].identity != identity) continue;
        reason = mismatch(in_flight[index], write, data);
        if (reason == "") begin
          consume(index, cycle, data);
          return;
        end
        if (first < 0) begin
          first = index;
          first_reason = reason;
        end
      end
      if (first < 0) begin
        report($sformatf("record with identity 0x%0h matches no sub-warp in flight", identity));
        return;
      end
      report($sformatf("record of sub-warp %0d (accepted in cycle %0d): %s",
                       in_flight[first].order, in_flight[first].accept_cycle, first_reason));
      in_flight.delete(first);
    endfunction

    function void consume(int index, longint cycle, logic [31:0] data[]);
      gzws_lsu_ref_subwarp entry = in_flight[index];
      if (entry.op == REF_LOAD)
        for (int lane = 0; lane < num_lanes; lane++)
        if (entry.lane_valid[lane] && entry.expected[lane].allows(data[lane]))
          entry.expected[lane].settle(data[lane]);
      last_latency  = cycle - entry.accept_cycle;
      last_order = entry.order;
      in_flight.delete(index);
    endfunction

    // memory as the unit left it; the testbench calls this for every word of either side
    function void check_memory_word(int unsigned word_address, logic [31:0] value);
      gzws_lsu_ref_word word = word_at(word_address);
      if (!word.allows(value)) begin
        report($sformatf("memory word at 0x%08h holds 0x%08h, expected %s", word_address << 2,
                         value, word.text()));
        word.settle(value);
      end else begin
        word.settle(value);
      end
    endfunction

    // the memory is known to hold every store, so a reset can no longer lose one
    function void checkpoint();
      history.delete();
    endfunction

    // Work in flight at a reset is lost, and a store since the last checkpoint may or may not
    // have reached memory, so each word may hold any value it had since then.
    function void reset_word(int unsigned word_address, logic [31:0] value);
      bit allowed = 1'b0;
      if (history.exists(word_address)) begin
        foreach (history[word_address][index])
          if (history[word_address][index] == value) allowed = 1'b1;
      end else begin
        allowed = word_at(word_address).allows(value);
      end
      if (!allowed)
        report($sformatf("after reset the word at 0x%08h holds 0x%08h, which no store wrote",
                         word_address << 2, value));
      shadow[word_address] = new(value);
    endfunction

    function void clear_counts();
      loads = 0;
      stores = 0;
      illegals = 0;
      accesses = 0;
      load_accesses = 0;
      store_accesses = 0;
    endfunction

    function void reset();
      in_flight.delete();
      clear_counts();
    endfunction

    function void finish();
      foreach (in_flight[index])
        report($sformatf("sub-warp %0d accepted in cycle %0d returned no record",
                         in_flight[index].order, in_flight[index].accept_cycle));
    endfunction
  endclass

endpackage
/* verilator lint_on UNUSEDSIGNAL */
