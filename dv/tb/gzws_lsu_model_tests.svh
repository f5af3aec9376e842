  // stall counters that the other tests leave unread
  localparam logic [CSR_ADDR_W-1:0] COUNTER_STALL_FILL = 12'h05c;
  localparam logic [CSR_ADDR_W-1:0] COUNTER_STALL_NO_INSTALL = 12'h060;

  // port trace, with the first read request and read response of each line
  typedef struct {
    longint cycle;
    tag_t   tag;
    lanes_t lane_valid;
  } traced_record_t;

  longint trace_accepts[$];
  traced_record_t trace_records[$];
  longint trace_acknowledges[$];
  int unsigned trace_read_line[int unsigned];
  longint trace_read_requests[int unsigned];
  longint trace_read_responses[int unsigned];
  int trace_dispatch_waits;
  bit trace_release_armed;
  int trace_release_index;
  int trace_release_delay;
  longint trace_arm_cycle;

  // The held read is let go from here, in the falling edge that sees the chosen sub-warp
  // taken or a later one, so that its offset from that sub-warp is exact.
  /* verilator lint_off BLKSEQ */
  always @(negedge clk) begin
    if (rst_n && log != null) begin
      if (dispatch_valid && dispatch_ready) trace_accepts.push_back(log.cycle);
      if (dispatch_valid && !dispatch_ready) trace_dispatch_waits++;
      if (writeback_valid && writeback_ready)
        trace_records.push_back(traced_record_t'{log.cycle, writeback_record.tag,
                                                 writeback_record.lane_valid});
      if (mem_request_valid && mem_request_ready && !mem_request.write) begin
        trace_read_line[int'(mem_request.mshr)] = int'(mem_request.line);
        if (!trace_read_requests.exists(int'(mem_request.line)))
          trace_read_requests[int'(mem_request.line)] = log.cycle;
      end
      if (mem_response_valid && mem_response_ready) begin
        if (mem_response.write) trace_acknowledges.push_back(log.cycle);
        else if (trace_read_line.exists(int'(mem_response.mshr)) &&
                 !trace_read_responses.exists(trace_read_line[int'(mem_response.mshr)]))
          trace_read_responses[trace_read_line[int'(mem_response.mshr)]] = log.cycle;
      end
      if (trace_release_armed && trace_accepts.size() > trace_release_index &&
          log.cycle >= trace_accepts[trace_release_index] + longint'(trace_release_delay)) begin
        memory.release_reads();
        trace_release_armed = 1'b0;
      end

      // a unit that waits on the held read would otherwise hang the test
      if (trace_release_armed && log.cycle > trace_arm_cycle + 2000) begin
        log.error("the sub-warp that lets the held read go was not taken within 2000 cycles");
        release_now();
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  function automatic void trace_start();
    trace_accepts.delete();
    trace_records.delete();
    trace_acknowledges.delete();
    trace_read_requests.delete();
    trace_read_responses.delete();
    trace_dispatch_waits = 0;
    trace_release_armed = 1'b0;
  endfunction

  // let the held read go this many cycles after the next sub-warp queued is taken
  function automatic void release_after_next(int delay);
    trace_release_index = trace_accepts.size() + send_queue.size();
    trace_release_delay = delay;
    trace_release_armed = 1'b1;
    trace_arm_cycle = log.cycle;
  endfunction

  function automatic void release_now();
    memory.release_reads();
    trace_release_armed = 1'b0;
  endfunction

  function automatic longint read_response_cycle(int unsigned line);
    return trace_read_responses.exists(line) ? trace_read_responses[line] : -1;
  endfunction

  // the cycle in which the record of a queued sub-warp was taken, or -1
  function automatic longint record_cycle(dispatch_t subwarp);
    foreach (trace_records[index])
    if (trace_records[index].tag == subwarp.tag &&
        trace_records[index].lane_valid == subwarp.lane_valid)
      return trace_records[index].cycle;
    return -1;
  endfunction

  function automatic string acknowledge_order(longint cycle);
    if (trace_acknowledges.size() != 0 && (cycle < 0 || trace_acknowledges[0] < cycle))
      return "before";
    return "after";
  endfunction

  // sub-warps with a chosen tag, so that their records can be found in the trace
  function automatic dispatch_t queue_word(logic [OPCODE_W-1:0] opcode, int warp, int dst_reg,
                                           int lane, int unsigned byte_address,
                                           logic [31:0] value = 0);
    queue_one(opcode, warp, lane, byte_address, value);
    send_queue[send_queue.size()-1].tag.dst_reg = reg_t'(dst_reg);
    return send_queue[send_queue.size()-1];
  endfunction

  function automatic dispatch_t queue_line(logic [OPCODE_W-1:0] opcode, int warp, int dst_reg,
                                           lanes_t lane_valid, int unsigned line);
    int unsigned address[] = new[NUM_LANES];
    foreach (address[lane]) address[lane] = address_of_line(line, lane);
    queue_lanes(opcode, warp, lane_valid, address, address_data(address));
    send_queue[send_queue.size()-1].tag.dst_reg = reg_t'(dst_reg);
    return send_queue[send_queue.size()-1];
  endfunction

  task automatic wait_read_request(int unsigned line, int limit);
    for (int cycle = 0; cycle < limit && !trace_read_requests.exists(line); cycle++)
      @(negedge clk);
    if (!trace_read_requests.exists(line))
      log.error($sformatf("no read of line 0x%0h within %0d cycles of its load", line, limit));
  endtask

  // every response of an earlier run taken, so that the trace holds this run's alone
  task automatic wait_memory_idle();
    for (int cycle = 0; cycle < 2000 && !memory.idle(); cycle++) @(negedge clk);
    if (!memory.idle()) log.error("the memory still owed responses 2000 cycles after a run");
  endtask

  task automatic wait_in_flight(int count, int limit);
    for (int cycle = 0; cycle < limit && model.in_flight.size() > count; cycle++) @(negedge clk);
    if (model.in_flight.size() > count)
      log.error($sformatf("%0d sub-warps in flight after %0d cycles, expected %0d",
                          model.in_flight.size(), limit, count));
  endtask

  // C1, a hit of B meets the install of A in one set. The ports do not show two users of the
  // data array in one cycle, so the meeting is seen through STALL_FILL and the data is checked.
  task automatic test_model_install_meets_hit();
    int runs_met = 0;
    dispatch_gap_percent = 0;
    writeback_ready_percent = 100;
    for (int offset = 0; offset <= 10; offset++) begin
      int unsigned line_a = line_in_set((4 + offset) % L1_SETS, 0);
      int unsigned line_b = line_in_set((4 + offset) % L1_SETS, 1);
      int unsigned fill_before, fill_after, install_before, install_after;
      longint response;
      int first_store;
      preload_line(line_a);
      preload_line(line_b);
      set_memory(1, 1, 0, 100);
      memory.hold_reads(line_a);
      wait_memory_idle();
      trace_start();

      // A held at the memory, B filled at once
      void'(queue_word(OPCODE_LW, 0, 1, 0, address_of_line(line_a, 0)));
      void'(queue_line(OPCODE_LW, 1, 2, '1, line_b));
      wait_read_request(line_a, 500);
      wait_in_flight(1, 2000);
      if (model.in_flight.size() > 1) begin
        release_now();
        wait_records();
        continue;
      end
      read_counter(COUNTER_STALL_FILL, fill_before);
      read_counter(CSR_STALL_INSTALL, install_before);

      // acknowledges come back after the window
      set_memory(40, 40, 0, 100);
      first_store = trace_accepts.size();
      release_after_next(offset);
      for (int index = 0; index < 16; index++) begin
        if (index % 2 == 0) begin
          int unsigned address[] = new[NUM_LANES];
          logic [31:0] data[] = new[NUM_LANES];
          foreach (address[lane]) begin
            address[lane] = address_of_line(line_b, lane);
            data[lane] = {8'hb0 + 8'(offset), 8'(index), 16'(lane)};
          end
          queue_lanes(OPCODE_SW, 1, 16'h000f, address, data);
        end else begin
          void'(queue_line(OPCODE_LW, 1, 3 + index, '1, line_b));
        end
      end
      wait_records();
      read_counter(COUNTER_STALL_FILL, fill_after);
      read_counter(CSR_STALL_INSTALL, install_after);

      response = read_response_cycle(line_a);
      if (response < 0) log.error($sformatf("offset %0d: the read of A was never taken", offset));
      else
        $display("install meets hit, offset %0d: read of A taken %0d cycles after the first store, %0d cycles of dispatch waiting, STALL_FILL +%0d, STALL_INSTALL +%0d",
                 offset, response - trace_accepts[first_store], trace_dispatch_waits,
                 fill_after - fill_before, install_after - install_before);
      if (fill_after != fill_before) runs_met++;
    end
    $display("install meets hit: %0d of 11 offsets made a hit wait for the install", runs_met);
    if (runs_met == 0)
      log.error("no offset made a hit of B wait for the install of A, so the sweep missed the case");
    finish_test();
  endtask

  // C2 (warp 1 stores, then loads) and C3 (warp 0 stores after its own load), with the read
  // of A let go from 10 cycles before to 10 cycles after the store is taken
  task automatic sweep_store_at_install(int store_warp);
    int other_warp = 1 - store_warp;
    int runs_kept = 0;
    int runs_dropped = 0;
    dispatch_gap_percent = 0;
    writeback_ready_percent = 100;
    for (int offset = -10; offset <= 10; offset++) begin
      int run = offset + 10;
      int unsigned line = line_in_set(run % L1_SETS, 2 + run / L1_SETS);
      logic [31:0] value = {8'h5a, 8'(store_warp), 16'(run)};
      dispatch_t store;
      longint response;
      longint store_return;
      int store_index;
      int unsigned no_install_before, no_install_after, install_before, install_after;
      int unsigned reads;
      preload_line(line);
      set_memory(1, 1, 0, 100);
      memory.hold_reads(line);
      read_counter(COUNTER_STALL_NO_INSTALL, no_install_before);
      read_counter(CSR_STALL_INSTALL, install_before);
      wait_memory_idle();
      trace_start();
      void'(queue_word(OPCODE_LW, 0, 1, 0, address_of_line(line, 0)));
      wait_read_request(line, 500);

      // the write acknowledge can overtake the read data in the odd runs
      if (run % 2 == 1) set_memory(1, 1, 0, 100);
      else set_memory(40, 40, 0, 100);
      store_index = trace_accepts.size();
      if (offset < 0) begin
        release_now();
        wait_cycles(-offset);
      end else begin
        release_after_next(offset);
      end
      store = queue_word(OPCODE_SW, store_warp, 2, 0, address_of_line(line, 0), value);
      if (store_warp == 1) void'(queue_word(OPCODE_LW, 1, 3, 0, address_of_line(line, 0)));
      wait_records();

      // barrier, then the other warp
      void'(queue_word(OPCODE_LW, other_warp, 4, 0, address_of_line(line, 0)));
      wait_records();
      read_counter(COUNTER_STALL_NO_INSTALL, no_install_after);
      read_counter(CSR_STALL_INSTALL, install_after);

      response = read_response_cycle(line);
      store_return = record_cycle(store);
      reads = memory.reads_of_line(line);
      if (response < 0 || trace_accepts.size() <= store_index) begin
        log.error($sformatf("offset %0d: the read of A or the store was never taken", offset));
        continue;
      end
      $display("store at install, warp %0d, offset %0d: from the store to the read response %0d cycles, to the store record %0d, acknowledge %s the read data, %0d reads of A, STALL_NO_INSTALL +%0d, STALL_INSTALL +%0d",
               store_warp, offset, response - trace_accepts[store_index],
               store_return - trace_accepts[store_index], acknowledge_order(response), reads,
               no_install_after - no_install_before, install_after - install_before);
      if (response > trace_accepts[store_index]) begin
        if (reads == 1) runs_kept++;
        else runs_dropped++;
      end

      // a store whose record returned while the read was outstanding met a line being read
      if (store_return >= 0 && store_return < response && reads != 2)
        log.error($sformatf("offset %0d: %0d reads of A, but the store returned while A was being read, so the line must not be kept and the last load must read it again",
                            offset, reads));
    end

    // Both outcomes among stores taken before the read response show that the sweep crossed
    // the install, so that some store reached T next to it.
    $display("store at install: of the stores taken before the read response, %0d left A kept and %0d left it invalid",
             runs_kept, runs_dropped);
    if (runs_kept == 0 || runs_dropped == 0)
      log.error("the sweep did not cross the install of A, so no store met it");
    finish_test();
  endtask

  task automatic test_model_store_before_install();
    sweep_store_at_install(1);
  endtask

  task automatic test_model_store_in_install();
    sweep_store_at_install(0);
  endtask

  // C4, a load of the storing warp, then of a third warp, behind a store to a line being read
  task automatic test_model_load_behind_store();
    for (int run = 0; run < 2; run++) begin
      int unsigned line = line_in_set(40 + run, 0);
      logic [31:0] value = {16'hc4c4, 16'(run)};
      dispatch_t store;
      dispatch_t load;
      int unsigned stalls_before, stalls_after;
      int unsigned reads;
      longint response;
      preload_line(line);
      set_memory(1, 1, 0, 100);
      memory.hold_reads(line);
      read_counter(COUNTER_STALL_NO_INSTALL, stalls_before);
      wait_memory_idle();
      trace_start();
      void'(queue_word(OPCODE_LW, 0, 1, 0, address_of_line(line, 0)));
      wait_read_request(line, 500);
      set_memory(5, 5, 0, 100);
      store = queue_word(OPCODE_SW, 1, 2, 0, address_of_line(line, 0), value);
      load = queue_word(OPCODE_LW, 1 + run, 3, 0, address_of_line(line, 0));
      for (int cycle = 0; cycle < 1000 && trace_acknowledges.size() == 0; cycle++)
        @(negedge clk);
      if (trace_acknowledges.size() == 0)
        log.error("no write acknowledge within 1000 cycles while the line read was held");
      wait_cycles(50);
      release_now();
      wait_records();
      read_counter(COUNTER_STALL_NO_INSTALL, stalls_after);

      response = read_response_cycle(line);
      reads = memory.reads_of_line(line);
      $display("load behind store, warp %0d: store record at %0d, load record at %0d, read of A taken at %0d, %0d reads of A, STALL_NO_INSTALL +%0d",
               1 + run, record_cycle(store), record_cycle(load), response, reads,
               stalls_after - stalls_before);
      if (reads != 2)
        log.error($sformatf("%0d reads of A, expected 2 (the load behind the store reads it again)",
                            reads));
      if (stalls_after - stalls_before < 50)
        log.error($sformatf("STALL_NO_INSTALL counted %0d cycles for a load that waited 50 cycles or more",
                            stalls_after - stalls_before));
      if (record_cycle(load) >= 0 && record_cycle(load) <= response)
        log.error("the load behind the store returned before the read it waits on");
    end
    finish_test();
  endtask

  // C5, a store taken while its line is being read, acknowledged before the read data in the
  // first run and after it in the second
  task automatic test_model_store_pending_line();
    for (int run = 0; run < 2; run++) begin
      int unsigned line = line_in_set(44 + run, 0);
      logic [31:0] value = {16'hc5c5, 16'(run)};
      dispatch_t store;
      int unsigned reads;
      longint response;
      preload_line(line);
      set_memory(1, 1, 0, 100);
      memory.hold_reads(line);
      wait_memory_idle();
      trace_start();
      void'(queue_line(OPCODE_LW, 0, 1, '1, line));
      wait_read_request(line, 500);
      if (run == 0) set_memory(5, 5, 0, 100);
      else set_memory(300, 300, 0, 100);
      store = queue_word(OPCODE_SW, 1, 2, 3, address_of_line(line, 3), value);
      for (int cycle = 0; cycle < 1000 && trace_accepts.size() < 2; cycle++) @(negedge clk);
      wait_cycles(100);
      release_now();
      wait_records();

      // barrier, then both warps
      void'(queue_line(OPCODE_LW, 0, 3, '1, line));
      void'(queue_word(OPCODE_LW, 1, 4, 3, address_of_line(line, 3)));
      wait_records();
      response = read_response_cycle(line);
      reads = memory.reads_of_line(line);
      $display("store to a line being read, run %0d: store record at %0d, acknowledge %s the read data, read taken at %0d, %0d reads of A",
               run, record_cycle(store), acknowledge_order(response), response, reads);
      if (reads != 2)
        log.error($sformatf("%0d reads of A, expected 2 (a store taken while A was read leaves A invalid)",
                            reads));
    end
    finish_test();
  endtask

  // Every warp loads a word of a line being read, then stores another word of it. A load
  // behind a store waits for the read and MSHR_TARGETS bounds the loads on one read, so the
  // warps go in groups of MSHR_TARGETS, each on its own line.
  task automatic test_model_sixteen_warps_pending_line();
    int group = NUM_WARPS < MSHR_TARGETS ? NUM_WARPS : MSHR_TARGETS;
    int unsigned store_line[] = new[NUM_WARPS];
    dispatch_gap_percent = 0;
    writeback_ready_percent = 100;
    for (int first = 0; first < NUM_WARPS; first += group) begin
      int last = (first + group < NUM_WARPS) ? first + group : NUM_WARPS;
      int unsigned line = line_in_set((48 + first / group) % L1_SETS, 0);
      dispatch_t stores[$];
      int waited;
      bit all_returned;
      int unsigned reads;
      int unsigned counters[4][3];
      logic [CSR_ADDR_W-1:0] counter_offsets[4] = '{COUNTER_STALL_FILL, COUNTER_STALL_NO_INSTALL,
                                                      CSR_STALL_TARGETS, CSR_STALL_QUEUE};
      preload_line(line);
      set_memory(1, 1, 0, 100);
      memory.hold_reads(line);
      foreach (counter_offsets[index]) read_counter(counter_offsets[index], counters[index][0]);
      wait_memory_idle();
      trace_start();
      for (int warp = first; warp < last; warp++)
      void'(queue_word(OPCODE_LW, warp, 1, warp % NUM_LANES,
                       address_of_line(line, warp % NUM_LANES)));
      wait_read_request(line, 500);

      // stores, one word each, whose records must not wait for the read
      set_memory(5, 5, 0, 100);
      for (int warp = first; warp < last; warp++) begin
        store_line[warp] = line;
        stores.push_back(queue_word(OPCODE_SW, warp, 2, (warp + 1) % NUM_LANES,
                                    address_of_line(line, (warp + 1) % NUM_LANES),
                                    {16'hd44d, 16'(warp)}));
      end
      for (waited = 0; waited < 2000; waited++) begin
        all_returned = 1'b1;
        foreach (stores[index]) if (record_cycle(stores[index]) < 0) all_returned = 1'b0;
        if (all_returned) break;
        @(negedge clk);
      end
      foreach (stores[index])
      if (record_cycle(stores[index]) < 0)
        log.error($sformatf("the store of warp %0d returned no record in %0d cycles while its line was being read",
                            stores[index].tag.warp, waited));
      if (trace_read_responses.exists(line)) log.error("the held read of the line was taken");
      foreach (counter_offsets[index]) read_counter(counter_offsets[index], counters[index][1]);

      // each storing warp reads its own word, behind the held read
      for (int warp = first; warp < last; warp++)
      void'(queue_word(OPCODE_LW, warp, 3, (warp + 1) % NUM_LANES,
                       address_of_line(line, (warp + 1) % NUM_LANES)));
      wait_cycles(20);
      release_now();
      wait_records();
      foreach (counter_offsets[index]) read_counter(counter_offsets[index], counters[index][2]);
      reads = memory.reads_of_line(line);
      $display("warps %0d to %0d on a line being read: store records within %0d cycles of being queued, %0d reads of the line; stall counts while the loads and stores passed, then up to the end: FILL %0d %0d, NO_INSTALL %0d %0d, TARGETS %0d %0d, QUEUE %0d %0d",
               first, last - 1, waited, reads, counters[0][1] - counters[0][0],
               counters[0][2] - counters[0][1], counters[1][1] - counters[1][0],
               counters[1][2] - counters[1][1], counters[2][1] - counters[2][0],
               counters[2][2] - counters[2][1], counters[3][1] - counters[3][0],
               counters[3][2] - counters[3][1]);
      if (reads != 2)
        log.error($sformatf("%0d reads of the line, expected 2 (the loads behind the stores read it again)",
                            reads));
    end

    // a load of the next warp after every record has returned
    for (int warp = 0; warp < NUM_WARPS; warp++)
    void'(queue_word(OPCODE_LW, (warp + 1) % NUM_WARPS, 5, (warp + 1) % NUM_LANES,
                     address_of_line(store_line[warp], (warp + 1) % NUM_LANES)));
    wait_records();
    finish_test();
  endtask
