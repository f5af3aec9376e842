// the assertions sample the asynchronous reset on the clock, as intended
/* verilator lint_off SYNCASYNCNET */
module gzws_writeback_checker
  import gzws_pkg::*;
#(
    parameter  int SKID_DEPTH   = 2,
    localparam int SKID_COUNT_W = $clog2(SKID_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_EXEC_UNITS-1:0] writeback_valid,
    input logic [NUM_EXEC_UNITS-1:0] writeback_ready,
    input writeback_t [NUM_EXEC_UNITS-1:0] writeback_record,
    input logic launch_writeback_valid,
    input launch_write_t launch_writeback_write,
    input logic writeback_launch_ready,
    input logic [NUM_LANES-1:0][NUM_BANKS-1:0] operand_writeback_bank_urgent,
    input logic [NUM_LANES-1:0][NUM_BANKS-1:0] writeback_operand_write_valid,
    input logic [NUM_LANES-1:0][NUM_BANKS-1:0][BANK_ADDR_W-1:0] writeback_operand_write_address,
    input data_t [NUM_LANES-1:0][NUM_BANKS-1:0] writeback_operand_write_data,
    input logic [NUM_WARPS-1:0] scoreboard_warp_drained,
    input logic [NUM_EXEC_UNITS-1:0] writeback_scoreboard_release_valid,
    input release_t [NUM_EXEC_UNITS-1:0] writeback_scoreboard_release,
    input logic [NUM_EXEC_UNITS-1:0] writeback_sched_credit_return,
    input logic writeback_reconv_branch_valid,
    input branch_record_t writeback_reconv_branch,
    input errors_t writeback_csr_error,
    input logic [NUM_EXEC_UNITS-1:0] skid_valid,
    input logic [NUM_EXEC_UNITS-1:0] skid_push,
    input logic [NUM_EXEC_UNITS-1:0] skid_pop,
    input writeback_t [NUM_EXEC_UNITS-1:0] skid_head,
    input logic [NUM_EXEC_UNITS-1:0][SKID_COUNT_W-1:0] skid_count,
    input logic [NUM_EXEC_UNITS-1:0] record_drop,
    input logic [NUM_EXEC_UNITS-1:0] write_request,
    input logic [NUM_EXEC_UNITS-1:0] write_accept,
    input logic [NUM_EXEC_UNITS-1:0] branch_accept,
    input logic [NUM_EXEC_UNITS-1:0] record_accept
);

  logic [     NUM_LANES-1:0][NUM_BANKS-1:0] writer_overlap;
  logic [     NUM_LANES-1:0][NUM_BANKS-1:0] writer_any;
  logic [NUM_EXEC_UNITS-1:0]                record_whole;
  logic                                     launch_whole;
  logic                                     launch_clear;
  logic [NUM_EXEC_UNITS-1:0]                branch_payload;
  logic                                     unused_other_errors;
  logic                                     write_held_by_read;

  assign unused_other_errors = ^{
      writeback_csr_error[NUM_ERRORS-1:ERR_RECORD_IDLE_WARP+1],
      writeback_csr_error[ERR_RECORD_IDLE_WARP-1:0]
  };

  function automatic int bank_index(warp_t warp, row_t row, reg_t register_index);
    return int'(bank_of(warp, row, register_index));
  endfunction

  // one lane of a write landed at its own bank, address and data
  function automatic logic lane_written(int lane, warp_t warp, row_t row, reg_t register_index,
                                        data_t data);
    int bank;
    bank = bank_index(warp, row, register_index);
    return writeback_operand_write_valid[lane][bank] &&
        writeback_operand_write_address[lane][bank] == bank_address(
        warp, row, register_index
    ) && writeback_operand_write_data[lane][bank] == data;
  endfunction

  // writers per bank
  always_comb begin
    writer_overlap = '0;
    writer_any = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        int writers;
        writers = 0;
        for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
          writers += int'(write_accept[unit] && skid_head[unit].lane_valid[lane] &&
                          bank_index(skid_head[unit].tag.warp, skid_head[unit].lane_row[lane],
                                     skid_head[unit].tag.dst_reg) == bank);
        end
        writers += int'(writeback_launch_ready && bank_index(
            launch_writeback_write.warp,
            launch_writeback_write.row,
            launch_writeback_write.register_index
        ) == bank);
        writer_overlap[lane][bank] = writers > 1;
        writer_any[lane][bank] = writers > 0;
      end
    end
  end

  // accepted records land whole
  always_comb begin
    record_whole   = '1;
    branch_payload = '0;
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (skid_head[unit].lane_valid[lane] && !lane_written(
                lane,
                skid_head[unit].tag.warp,
                skid_head[unit].lane_row[lane],
                skid_head[unit].tag.dst_reg,
                skid_head[unit].data[lane]
            )) begin
          record_whole[unit] = 1'b0;
        end
      end
      branch_payload[unit] = skid_head[unit].tag.branch &&
          writeback_reconv_branch.warp == skid_head[unit].tag.warp &&
          writeback_reconv_branch.lane_valid == skid_head[unit].lane_valid &&
          writeback_reconv_branch.lane_row == skid_head[unit].lane_row &&
          writeback_reconv_branch.taken == skid_head[unit].taken;
    end
  end

  // launch write whole and clear of unit records
  always_comb begin
    launch_whole = 1'b1;
    launch_clear = 1'b1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!lane_written(
              lane,
              launch_writeback_write.warp,
              launch_writeback_write.row,
              launch_writeback_write.register_index,
              launch_writeback_write.data[lane]
          )) begin
        launch_whole = 1'b0;
      end
      for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
        if (write_request[unit] && skid_head[unit].lane_valid[lane] && bank_index(
                skid_head[unit].tag.warp,
                skid_head[unit].lane_row[lane],
                skid_head[unit].tag.dst_reg
            ) == bank_index(
                launch_writeback_write.warp,
                launch_writeback_write.row,
                launch_writeback_write.register_index
            )) begin
          launch_clear = 1'b0;
        end
      end
    end
  end

  // record writes refused by an urgent read
  always_comb begin
    write_held_by_read = 1'b0;
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (write_request[unit] && skid_head[unit].lane_valid[lane] &&
            operand_writeback_bank_urgent[lane][bank_index(
                skid_head[unit].tag.warp,
                skid_head[unit].lane_row[lane],
                skid_head[unit].tag.dst_reg
            )]) begin
          write_held_by_read = 1'b1;
        end
      end
    end
  end

  // bank writes
  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) writer_overlap == '0)
  else $error("two writers on one bank");

  a_no_urgent_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (writeback_operand_write_valid & operand_writeback_bank_urgent) == '0)
  else $error("write to a bank held by an urgent read");

  a_write_explained :
  assert property (@(posedge clk) disable iff (!rst_n) writeback_operand_write_valid == writer_any)
  else $error("bank write without an accepted writer");

  // launch writes
  a_launch_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      writeback_launch_ready |-> launch_writeback_valid && launch_whole && launch_clear)
  else $error("launch write partial or on a bank a unit record wants");

  a_launch_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch_writeback_valid && !writeback_launch_ready |=>
      launch_writeback_valid && $stable(
      launch_writeback_write
  ))
  else $error("launch write withdrawn before ready");

  for (genvar unit = 0; unit < NUM_EXEC_UNITS; unit++) begin : g_unit
    // writeback port
    a_ready_reset :
    assert property (@(posedge clk) !rst_n |-> !writeback_ready[unit])
    else $error("writeback ready in reset");

    a_record_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        writeback_valid[unit] && !writeback_ready[unit] |=>
        writeback_valid[unit] && $stable(
        writeback_record[unit]
    ))
    else $error("writeback record withdrawn before ready");

    a_skid_no_overrun :
    assert property (@(posedge clk) disable iff (!rst_n)
        skid_push[unit] |-> skid_count[unit] != SKID_COUNT_W'(SKID_DEPTH) || skid_pop[unit])
    else $error("writeback skid overrun");

    a_ready_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        skid_count[unit] == '0 |=> writeback_ready[unit])
    else $error("writeback ready low with an empty skid");

    // acceptance
    a_record_whole :
    assert property (@(posedge clk) disable iff (!rst_n) write_accept[unit] |-> record_whole[unit])
    else $error("record accepted without all of its lanes written");

    a_release_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        writeback_scoreboard_release_valid[unit] == writeback_sched_credit_return[unit])
    else $error("release and credit return disagree");

    a_release_match :
    assert property (@(posedge clk) disable iff (!rst_n)
        writeback_scoreboard_release_valid[unit] |->
        skid_valid[unit] && skid_pop[unit] && !scoreboard_warp_drained[skid_head[unit].tag.warp] &&
        writeback_scoreboard_release[unit].warp == skid_head[unit].tag.warp &&
        writeback_scoreboard_release[unit].register_index == skid_head[unit].tag.dst_reg &&
        writeback_scoreboard_release[unit].write ==
        (skid_head[unit].write && !skid_head[unit].tag.branch))
    else $error("release does not match the accepted record");

    a_pop_accounted :
    assert property (@(posedge clk) disable iff (!rst_n)
        skid_pop[unit] |-> record_drop[unit] || writeback_scoreboard_release_valid[unit])
    else $error("record left the skid without release or drop");

    a_drop_no_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        record_drop[unit] |-> !writeback_scoreboard_release_valid[unit] && !record_accept[unit])
    else $error("record for an idle warp was released");

    a_drop_error :
    assert property (@(posedge clk) disable iff (!rst_n)
        record_drop[unit] |=> writeback_csr_error[ERR_RECORD_IDLE_WARP])
    else $error("idle warp record without error");

    a_plain_at_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        skid_valid[unit] && !record_drop[unit] && !skid_head[unit].tag.branch &&
        !skid_head[unit].write |-> writeback_scoreboard_release_valid[unit])
    else $error("record without bank write not accepted at once");

    // branch records
    a_branch_passed :
    assert property (@(posedge clk) disable iff (!rst_n)
        branch_accept[unit] |-> writeback_reconv_branch_valid && branch_payload[unit])
    else $error("branch record not passed to the reconvergence unit");
  end

  a_branch_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) writeback_reconv_branch_valid |-> $onehot(
      branch_accept
  ))
  else $error("branch mask without exactly one branch record");

  a_error_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      writeback_csr_error[ERR_RECORD_IDLE_WARP] |-> $past(
      record_drop != '0
  ))
  else $error("idle warp error without a dropped record");

  // test plan cover points
  c_urgent_read_holds_write :
  cover property (@(posedge clk) disable iff (!rst_n) write_held_by_read);

endmodule

bind gzws_writeback gzws_writeback_checker u_writeback_checker (.*);
