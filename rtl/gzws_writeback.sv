module gzws_writeback
  import gzws_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_EXEC_UNITS-1:0] writeback_valid,
    output logic [NUM_EXEC_UNITS-1:0] writeback_ready,
    input writeback_t [NUM_EXEC_UNITS-1:0] writeback_record,
    input logic launch_writeback_valid,
    input launch_write_t launch_writeback_write,
    output logic writeback_launch_ready,
    input logic [NUM_LANES-1:0][NUM_BANKS-1:0] operand_writeback_bank_urgent,
    output logic [NUM_LANES-1:0][NUM_BANKS-1:0] writeback_operand_write_valid,
    output logic [NUM_LANES-1:0][NUM_BANKS-1:0][BANK_ADDR_W-1:0] writeback_operand_write_address,
    output data_t [NUM_LANES-1:0][NUM_BANKS-1:0] writeback_operand_write_data,
    input logic [NUM_WARPS-1:0] scoreboard_warp_drained,
    output logic [NUM_EXEC_UNITS-1:0] writeback_scoreboard_release_valid,
    output release_t [NUM_EXEC_UNITS-1:0] writeback_scoreboard_release,
    output logic [NUM_EXEC_UNITS-1:0] writeback_sched_credit_return,
    output logic writeback_reconv_branch_valid,
    output branch_record_t writeback_reconv_branch,
    output errors_t writeback_csr_error
);

  localparam int SKID_DEPTH = 2;
  localparam int SKID_COUNT_W = $clog2(SKID_DEPTH + 1);

  typedef logic [EXEC_UNIT_W-1:0] unit_index_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [BANK_ADDR_W-1:0] bank_address_t;

  // skids
  logic          [NUM_EXEC_UNITS-1:0]                     skid_ready_q;
  logic          [NUM_EXEC_UNITS-1:0]                     skid_push;
  logic          [NUM_EXEC_UNITS-1:0]                     skid_pop;
  logic          [NUM_EXEC_UNITS-1:0]                     skid_valid;
  writeback_t    [NUM_EXEC_UNITS-1:0]                     skid_head;
  logic          [NUM_EXEC_UNITS-1:0][  SKID_COUNT_W-1:0] skid_count;

  // record classes
  logic          [NUM_EXEC_UNITS-1:0]                     record_drop;
  logic          [NUM_EXEC_UNITS-1:0]                     branch_request;
  logic          [NUM_EXEC_UNITS-1:0]                     write_request;
  logic          [NUM_EXEC_UNITS-1:0]                     plain_request;
  logic          [NUM_EXEC_UNITS-1:0]                     branch_accept;
  logic          [NUM_EXEC_UNITS-1:0]                     write_accept;
  logic          [NUM_EXEC_UNITS-1:0]                     record_accept;
  unit_index_t                                            branch_index;
  logic                                                   branch_any;

  // bank selection
  bank_t         [NUM_EXEC_UNITS-1:0][     NUM_LANES-1:0] record_bank;
  bank_address_t [NUM_EXEC_UNITS-1:0][     NUM_LANES-1:0] record_address;
  logic          [NUM_EXEC_UNITS-1:0][     NUM_LANES-1:0] record_lane_write;
  unit_index_t                                            write_priority_q;
  logic          [NUM_EXEC_UNITS-1:0][NUM_EXEC_UNITS-1:0] precedes;
  logic          [NUM_EXEC_UNITS-1:0]                     write_blocked;
  logic          [NUM_EXEC_UNITS-1:0]                     write_first;
  unit_index_t                                            write_first_index;

  // launch write
  bank_t                                                  launch_bank;
  bank_address_t                                          launch_address;
  logic                                                   launch_blocked;
  logic                                                   launch_accept;

  logic                                                   idle_warp_error_q;

  // skid buffers
  // ready is registered, so it is set only when a record pushed this cycle still leaves room
  for (genvar unit = 0; unit < NUM_EXEC_UNITS; unit++) begin : g_skid
    logic [SKID_COUNT_W-1:0] count_next;
    logic                    skid_empty;
    logic                    unused_skid_full;

    assign skid_push[unit] = writeback_valid[unit] && skid_ready_q[unit];
    assign skid_valid[unit] = !skid_empty;
    assign count_next = skid_count[unit] + SKID_COUNT_W'(skid_push[unit]) -
        SKID_COUNT_W'(skid_pop[unit]);

    gzws_fifo #(
        .T    (writeback_t),
        .DEPTH(SKID_DEPTH)
    ) u_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (skid_push[unit]),
        .push_data(writeback_record[unit]),
        .pop      (skid_pop[unit]),
        .pop_data (skid_head[unit]),
        .empty    (skid_empty),
        .full     (unused_skid_full),
        .count    (skid_count[unit])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        skid_ready_q[unit] <= 1'b0;
      end else begin
        skid_ready_q[unit] <= count_next != SKID_COUNT_W'(SKID_DEPTH);
      end
    end
  end

  assign writeback_ready = skid_ready_q;

  // record classes
  always_comb begin
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      record_drop[unit] = skid_valid[unit] && scoreboard_warp_drained[skid_head[unit].tag.warp];
      branch_request[unit] = skid_valid[unit] && !record_drop[unit] && skid_head[unit].tag.branch;
      write_request[unit] = skid_valid[unit] && !record_drop[unit] &&
          !skid_head[unit].tag.branch && skid_head[unit].write;
      plain_request[unit] = skid_valid[unit] && !record_drop[unit] &&
          !skid_head[unit].tag.branch && !skid_head[unit].write;
    end
  end

  // branch records
  // branches come from the alu only, the arbiter merely keeps a second one from being lost
  gzws_rr_arbiter #(
      .NUM_REQUESTS(NUM_EXEC_UNITS)
  ) u_branch_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (branch_request),
      .advance    (1'b1),
      .grant      (branch_accept),
      .grant_valid(branch_any),
      .grant_index(branch_index)
  );

  assign writeback_reconv_branch_valid = branch_any;
  assign writeback_reconv_branch.warp = skid_head[branch_index].tag.warp;
  assign writeback_reconv_branch.lane_valid = skid_head[branch_index].lane_valid;
  assign writeback_reconv_branch.lane_row = skid_head[branch_index].lane_row;
  assign writeback_reconv_branch.taken = skid_head[branch_index].taken;

  // bank and address per lane
  always_comb begin
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        record_bank[unit][lane] = bank_of(skid_head[unit].tag.warp, skid_head[unit].lane_row[lane],
                                          skid_head[unit].tag.dst_reg);
        record_address[unit][lane] = bank_address(
            skid_head[unit].tag.warp, skid_head[unit].lane_row[lane], skid_head[unit].tag.dst_reg);
        record_lane_write[unit][lane] = write_request[unit] && skid_head[unit].lane_valid[lane];
      end
    end
  end

  // write priority
  // one rotating order serves every bank, so the first record in that order wins all of its
  // banks at once and two records can never hold each other off lane by lane
  always_comb begin
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      for (int other = 0; other < NUM_EXEC_UNITS; other++) begin
        precedes[other][unit] = unit_index_t'(unit_index_t'(other) - write_priority_q) <
            unit_index_t'(unit_index_t'(unit) - write_priority_q);
      end
    end
  end

  // a record is blocked by an urgent bank or by an earlier writer on any of its banks
  always_comb begin
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      write_blocked[unit] = 1'b0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (record_lane_write[unit][lane] &&
            operand_writeback_bank_urgent[lane][record_bank[unit][lane]]) begin
          write_blocked[unit] = 1'b1;
        end
        for (int other = 0; other < NUM_EXEC_UNITS; other++) begin
          if (precedes[other][unit] && record_lane_write[unit][lane] &&
              record_lane_write[other][lane] &&
              record_bank[other][lane] == record_bank[unit][lane]) begin
            write_blocked[unit] = 1'b1;
          end
        end
      end
      write_accept[unit] = write_request[unit] && !write_blocked[unit];
    end
  end

  always_comb begin
    write_first = write_accept;
    write_first_index = '0;
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      for (int other = 0; other < NUM_EXEC_UNITS; other++) begin
        if (precedes[other][unit] && write_accept[other]) begin
          write_first[unit] = 1'b0;
        end
      end
    end
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      if (write_first[unit]) begin
        write_first_index = unit_index_t'(unit);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_priority_q <= '0;
    end else if (write_accept != '0) begin
      write_priority_q <= write_first_index + 1'b1;
    end
  end

  // launch write, only on banks that no unit record asks for
  assign launch_bank = bank_of(
      launch_writeback_write.warp, launch_writeback_write.row, launch_writeback_write.register_index
  );
  assign launch_address = bank_address(
      launch_writeback_write.warp, launch_writeback_write.row, launch_writeback_write.register_index
  );

  always_comb begin
    launch_blocked = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (operand_writeback_bank_urgent[lane][launch_bank]) begin
        launch_blocked = 1'b1;
      end
      for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
        if (record_lane_write[unit][lane] && record_bank[unit][lane] == launch_bank) begin
          launch_blocked = 1'b1;
        end
      end
    end
  end

  assign launch_accept = launch_writeback_valid && !launch_blocked;
  assign writeback_launch_ready = launch_accept;

  // bank write ports
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        writeback_operand_write_valid[lane][bank] = 1'b0;
        writeback_operand_write_address[lane][bank] = '0;
        writeback_operand_write_data[lane][bank] = '0;
        for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
          if (write_accept[unit] && skid_head[unit].lane_valid[lane] &&
              record_bank[unit][lane] == bank_t'(bank)) begin
            writeback_operand_write_valid[lane][bank] = 1'b1;
            writeback_operand_write_address[lane][bank] =
                writeback_operand_write_address[lane][bank] | record_address[unit][lane];
            writeback_operand_write_data[lane][bank] =
                writeback_operand_write_data[lane][bank] | skid_head[unit].data[lane];
          end
        end
        if (launch_accept && launch_bank == bank_t'(bank)) begin
          writeback_operand_write_valid[lane][bank] = 1'b1;
          writeback_operand_write_address[lane][bank] =
              writeback_operand_write_address[lane][bank] | launch_address;
          writeback_operand_write_data[lane][bank] =
              writeback_operand_write_data[lane][bank] | launch_writeback_write.data[lane];
        end
      end
    end
  end

  // acceptance
  assign record_accept = write_accept | branch_accept | plain_request;
  assign skid_pop = record_accept | record_drop;

  always_comb begin
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      writeback_scoreboard_release_valid[unit] = record_accept[unit];
      writeback_scoreboard_release[unit].warp = skid_head[unit].tag.warp;
      writeback_scoreboard_release[unit].register_index = skid_head[unit].tag.dst_reg;
      writeback_scoreboard_release[unit].write = write_request[unit];
    end
  end

  assign writeback_sched_credit_return = record_accept;

  // record for an idle warp
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_warp_error_q <= 1'b0;
    end else begin
      idle_warp_error_q <= record_drop != '0;
    end
  end

  always_comb begin
    writeback_csr_error = '0;
    writeback_csr_error[ERR_RECORD_IDLE_WARP] = idle_warp_error_q;
  end

endmodule
