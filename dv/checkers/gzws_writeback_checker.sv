// the assertions sample the asynchronous reset on the clock, as intended
/* verilator lint_off SYNCASYNCNET */
module gzws_writeback_checker
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_BANKS,
    parameter int NUM_REGS,
    parameter variant_e VARIANT,
    parameter int SKID_DEPTH = 2,
    localparam int SKID_COUNT_W = $clog2(SKID_DEPTH + 1),
    localparam int RETIRE_COUNT_W = $clog2(RETIRE_DEPTH + 1),
    localparam int NUM_SLICES = (VARIANT == VARIANT_C) ? NUM_LANES : 1,
    `include "gzws_bank_sizes.svh"
    `include "gzws_types.svh"
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_EXEC_UNITS-1:0] writeback_valid,
    input logic [NUM_EXEC_UNITS-1:0] writeback_ready,
    input writeback_t [NUM_EXEC_UNITS-1:0] writeback_record,
    input logic launch_writeback_valid,
    input launch_write_t launch_writeback_write,
    input logic writeback_launch_ready,
    input logic [NUM_LANES-1:0][NUM_BANKS-1:0] writeback_operand_write_valid,
    input logic [NUM_LANES-1:0][NUM_BANKS-1:0][BANK_ADDR_W-1:0] writeback_operand_write_address,
    input data_t [NUM_LANES-1:0][NUM_BANKS-1:0] writeback_operand_write_data,
    input logic [NUM_WARPS-1:0] scoreboard_writeback_owed,
    input logic [NUM_EXEC_UNITS-1:0] writeback_scoreboard_taken_valid,
    input warp_t [NUM_EXEC_UNITS-1:0] writeback_scoreboard_taken_warp,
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
    input logic [NUM_EXEC_UNITS-1:0][NUM_SLICES-1:0][NUM_BANKS-1:0] skid_need,
    input logic [NUM_EXEC_UNITS-1:0][SKID_COUNT_W-1:0] skid_count,
    input logic [NUM_EXEC_UNITS-1:0] record_drop,
    input logic [NUM_EXEC_UNITS-1:0] write_request,
    input logic [NUM_EXEC_UNITS-1:0] plain_request,
    input logic [NUM_EXEC_UNITS-1:0] write_accept,
    input logic [NUM_EXEC_UNITS-1:0] branch_accept,
    input logic [NUM_EXEC_UNITS-1:0] record_accept,
    input logic [NUM_EXEC_UNITS-1:0] slots_ok,
    input logic [NUM_EXEC_UNITS-1:0] retire_free,
    input logic [NUM_EXEC_UNITS-1:0][RETIRE_COUNT_W-1:0] retire_count_q,
    input logic [NUM_EXEC_UNITS-1:0][RETIRE_DEPTH-1:0][NUM_SLICES-1:0] retire_pending_q,
    input logic [NUM_EXEC_UNITS-1:0][RETIRE_DEPTH-1:0][NUM_SLICES-1:0] retire_pending_d
);

  typedef struct {
    writeback_t record;
    lanes_t     left;
  } accepted_t;

  accepted_t accepted[NUM_EXEC_UNITS][$];

  logic [NUM_EXEC_UNITS-1:0] branch_payload;
  logic [NUM_EXEC_UNITS-1:0] completions_paired;
  logic [NUM_SLICES-1:0][NUM_BANKS-1:0] queue_writers_ok;
  logic unused_other_errors;

  `include "gzws_bank_of.svh"
  `include "gzws_bank_address.svh"

  assign unused_other_errors = ^{
      writeback_csr_error[NUM_ERRORS-1:ERR_RECORD_IDLE_WARP+1],
      writeback_csr_error[ERR_RECORD_IDLE_WARP-1:0]
  };

  always_comb begin
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      branch_payload[unit] = skid_head[unit].tag.branch &&
          writeback_reconv_branch.warp == skid_head[unit].tag.warp &&
          writeback_reconv_branch.lane_valid == skid_head[unit].lane_valid &&
          writeback_reconv_branch.lane_row == skid_head[unit].lane_row &&
          writeback_reconv_branch.taken == skid_head[unit].taken;
    end
  end

  // at most one record enters each slot queue per cycle
  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        int writers;
        writers = 0;
        for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
          writers += int'(write_accept[unit] && skid_need[unit][slice][bank]);
        end
        queue_writers_ok[slice][bank] = writers <= 1;
      end
    end
  end

  // records of one port whose last writes land in the same cycle
  always_comb begin
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      int completed;
      completed = 0;
      for (int entry = 0; entry < RETIRE_DEPTH; entry++) begin
        completed += int'(retire_pending_q[unit][entry] != '0 &&
                          retire_pending_d[unit][entry] == '0);
      end
      completions_paired[unit] = completed >= 2;
    end
  end

  // model of the taken records: each lane must be written exactly once, at its own bank,
  // address and data, before its record retires, and records retire in the order taken
  // a launch lane may be written before the cycle the beat is taken, and no unit record
  // writes the registers of a warp that is being launched
  function automatic logic launch_lane(int lane, int bank);
    return launch_writeback_valid && bank == int'(bank_of(
        launch_writeback_write.warp,
        launch_writeback_write.row,
        launch_writeback_write.register_index
    )) && writeback_operand_write_address[lane][bank] == bank_address(
        launch_writeback_write.warp,
        launch_writeback_write.row,
        launch_writeback_write.register_index
    ) && writeback_operand_write_data[lane][bank] == launch_writeback_write.data[lane];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) accepted[unit].delete();
    end else begin
      // retirement, judged before this cycle's writes
      for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
        if (writeback_scoreboard_release_valid[unit]) begin
          if (accepted[unit].size() == 0) begin
            $error("port %0d retired a record it never took", unit);
          end else begin
            accepted_t oldest;
            oldest = accepted[unit].pop_front();
            if (oldest.left != '0) begin
              $error("port %0d retired a record with lanes %h unwritten", unit, oldest.left);
            end
            if (writeback_scoreboard_release[unit].warp != oldest.record.tag.warp ||
                writeback_scoreboard_release[unit].register_index != oldest.record.tag.dst_reg ||
                writeback_scoreboard_release[unit].write !=
                (oldest.record.write && !oldest.record.tag.branch)) begin
              $error("port %0d retired out of order", unit);
            end
          end
        end
      end

      // bank writes
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (writeback_operand_write_valid[lane][bank] && !launch_lane(lane, bank)) begin
            int match_count;
            match_count = 0;
            for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
              foreach (accepted[unit][index]) begin
                writeback_t record;
                record = accepted[unit][index].record;
                if (accepted[unit][index].left[lane] && int'(bank_of(
                        record.tag.warp, record.lane_row[lane], record.tag.dst_reg
                    )) == bank && writeback_operand_write_address[lane][bank] == bank_address(
                        record.tag.warp, record.lane_row[lane], record.tag.dst_reg
                    )) begin
                  match_count++;
                  accepted[unit][index].left[lane] = 1'b0;
                  if (writeback_operand_write_data[lane][bank] != record.data[lane]) begin
                    $error("lane %0d bank %0d written with the wrong data", lane, bank);
                  end
                end
              end
            end
            if (match_count != 1) begin
              $error("lane %0d bank %0d write matches %0d taken records", lane, bank, match_count);
            end
          end
        end
      end

      // records taken in this cycle
      for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
        if (record_accept[unit]) begin
          accepted_t taken;
          taken.record = skid_head[unit];
          taken.left   = write_request[unit] ? skid_head[unit].lane_valid : '0;
          accepted[unit].push_back(taken);
        end
      end
    end
  end

  a_queue_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) queue_writers_ok == '1)
  else $error("two records entered one slot queue in one cycle");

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
    a_accept_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        record_accept[unit] |-> retire_free[unit] && (!write_accept[unit] || slots_ok[unit]))
    else $error("record taken without a retirement entry or a free slot");

    a_retire_within_depth :
    assert property (@(posedge clk) disable iff (!rst_n)
        retire_count_q[unit] <= RETIRE_COUNT_W'(RETIRE_DEPTH))
    else $error("retirement entries above their depth");

    a_taken_is_accept :
    assert property (@(posedge clk) disable iff (!rst_n)
        writeback_scoreboard_taken_valid[unit] == record_accept[unit] &&
        (!record_accept[unit] ||
         writeback_scoreboard_taken_warp[unit] == skid_head[unit].tag.warp))
    else $error("taken count update does not match the taken record");

    a_release_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        writeback_scoreboard_release_valid[unit] == writeback_sched_credit_return[unit])
    else $error("release and credit return disagree");

    a_pop_accounted :
    assert property (@(posedge clk) disable iff (!rst_n)
        skid_pop[unit] |-> record_drop[unit] ^ record_accept[unit])
    else $error("record left the skid without being taken or dropped");

    a_drop_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        record_drop[unit] |-> !scoreboard_writeback_owed[skid_head[unit].tag.warp])
    else $error("record dropped for a warp with records owed");

    a_drop_error :
    assert property (@(posedge clk) disable iff (!rst_n)
        record_drop[unit] |=> writeback_csr_error[ERR_RECORD_IDLE_WARP])
    else $error("idle warp record without error");

    a_plain_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        plain_request[unit] && retire_free[unit] |-> record_accept[unit])
    else $error("record without bank write not taken with room to retire");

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
  c_retire_same_cycle_completions :
  cover property (@(posedge clk) disable iff (!rst_n) completions_paired != '0);

  c_record_held_slots_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      (write_request & retire_free & ~slots_ok) != '0);

endmodule

bind gzws_writeback gzws_writeback_checker #(
    .NUM_WARPS (NUM_WARPS),
    .WARP_WIDTH(WARP_WIDTH),
    .NUM_LANES (NUM_LANES),
    .NUM_BANKS (NUM_BANKS),
    .NUM_REGS  (NUM_REGS),
    .VARIANT   (VARIANT)
) u_writeback_checker (.*);
