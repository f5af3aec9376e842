module gzws_operand_checker
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_BANKS,
    parameter int NUM_COLLECTORS,
    parameter int NUM_REGS,
    parameter variant_e VARIANT,
    localparam int NUM_SLICES = (VARIANT == VARIANT_C) ? NUM_LANES : 1,
    `include "gzws_bank_sizes.svh"
    `include "gzws_types.svh"
) (
    input logic clk,
    input logic rst_n,
    input logic former_operand_alloc_valid_c0,
    input subwarp_t former_operand_alloc_c0,
    input logic operand_former_ready_c0,
    input logic [NUM_COLLECTORS-1:0] operand_dispatch_busy,
    input logic [NUM_COLLECTORS-1:0] operand_dispatch_complete,
    input unit_e [NUM_COLLECTORS-1:0] operand_dispatch_unit,
    input logic [NUM_COLLECTORS-1:0][NUM_COLLECTORS-1:0] operand_dispatch_older,
    input logic [NUM_COLLECTORS-1:0] dispatch_operand_take,
    input logic [NUM_LANES-1:0][NUM_BANKS-1:0] writeback_operand_write_valid,
    input logic [NUM_LANES-1:0][NUM_BANKS-1:0] operand_writeback_bank_urgent,
    input logic [NUM_LANES-1:0][NUM_BANKS-1:0] arbiter_regfile_read_enable,
    input logic [NUM_COLLECTORS-1:0] arbiter_collector_alloc,
    input logic [NUM_SLICES-1:0][NUM_SOURCES-1:0] arbiter_collector_new_request,
    input logic [NUM_SLICES-1:0][NUM_SOURCES-1:0][BANK_W-1:0] arbiter_collector_new_bank,
    input logic [NUM_COLLECTORS-1:0][NUM_SLICES-1:0][NUM_SOURCES-1:0] collector_arbiter_pending,
    input logic     [NUM_COLLECTORS-1:0][    NUM_SLICES-1:0][NUM_SOURCES-1:0][BANK_W-1:0] collector_arbiter_bank,
    input lanes_t [NUM_COLLECTORS-1:0] collector_arbiter_lanes,
    input logic [NUM_COLLECTORS-1:0][NUM_SLICES-1:0][NUM_SOURCES-1:0] arbiter_collector_grant
);

  // assertions are disabled by the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */

  localparam int LOST_W = $clog2(READ_WAIT_MAX + 2) + 1;
  localparam logic [LOST_W-1:0] LOST_LIMIT = LOST_W'(READ_WAIT_MAX);

  logic [NUM_COLLECTORS-1:0][    NUM_SLICES-1:0][NUM_SOURCES-1:0][LOST_W-1:0] lost_q;
  logic [NUM_COLLECTORS-1:0][    NUM_SLICES-1:0][NUM_SOURCES-1:0]             blocked;
  logic [    NUM_SLICES-1:0][   NUM_SOURCES-1:0]                              new_blocked;
  logic [NUM_COLLECTORS-1:0][NUM_COLLECTORS-1:0]                              age_broken;
  logic [NUM_EXEC_UNITS-1:0]                                                  take_twice;
  logic [NUM_COLLECTORS-1:0]                                                  grant_without_read;
  logic                                                                       bound_read_wins;
  logic                                                                       write_wins;

  function automatic logic slice_write(int slice, logic [BANK_W-1:0] bank, lanes_t lanes,
                                       logic [NUM_LANES-1:0][NUM_BANKS-1:0] write_valid);
    logic hit;
    hit = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if ((VARIANT == VARIANT_R || lane == slice) && lanes[lane] && write_valid[lane][bank]) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // cycles each read has lost to a write, counted here independently of the arbiter
  always_comb begin
    for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        for (int source = 0; source < NUM_SOURCES; source++) begin
          blocked[collector][slice][source] = slice_write(
            slice,
            collector_arbiter_bank[collector][slice][source],
            collector_arbiter_lanes[collector],
            writeback_operand_write_valid
          );
        end
      end
    end
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int source = 0; source < NUM_SOURCES; source++) begin
        new_blocked[slice][source] = slice_write(
          slice,
          arbiter_collector_new_bank[slice][source],
          former_operand_alloc_c0.lane_valid,
          writeback_operand_write_valid
        );
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= '0;
    end else begin
      for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          for (int source = 0; source < NUM_SOURCES; source++) begin
            if (arbiter_collector_alloc[collector]) begin
              lost_q[collector][slice][source] <= LOST_W'(
                  arbiter_collector_new_request[slice][source] &&
                  !arbiter_collector_grant[collector][slice][source] &&
                  new_blocked[slice][source]);
            end else if (collector_arbiter_pending[collector][slice][source] &&
                         !arbiter_collector_grant[collector][slice][source]) begin
              if (blocked[collector][slice][source] && !(&lost_q[collector][slice][source])) begin
                lost_q[collector][slice][source] <= lost_q[collector][slice][source] + 1'b1;
              end
            end else begin
              lost_q[collector][slice][source] <= '0;
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int row = 0; row < NUM_COLLECTORS; row++) begin
      for (int column = 0; column < NUM_COLLECTORS; column++) begin
        age_broken[row][column] = (row == column) ? operand_dispatch_older[row][column] :
            operand_dispatch_older[row][column] == operand_dispatch_older[column][row];
      end
    end
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      take_twice[unit] = 1'b0;
      for (int first = 0; first < NUM_COLLECTORS; first++) begin
        for (int second = first + 1; second < NUM_COLLECTORS; second++) begin
          if (dispatch_operand_take[first] && dispatch_operand_take[second] &&
              operand_dispatch_unit[first] == unit_e'(unit) &&
              operand_dispatch_unit[second] == unit_e'(unit)) begin
            take_twice[unit] = 1'b1;
          end
        end
      end
    end
    for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
      grant_without_read[collector] = !arbiter_collector_alloc[collector] &&
          (arbiter_collector_grant[collector] & ~collector_arbiter_pending[collector]) != '0;
    end
  end

  // reads meeting writes, with the read at its wait bound or below it
  always_comb begin
    bound_read_wins = 1'b0;
    write_wins = 1'b0;
    for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        for (int source = 0; source < NUM_SOURCES; source++) begin
          if (collector_arbiter_pending[collector][slice][source] &&
              arbiter_collector_grant[collector][slice][source] &&
              lost_q[collector][slice][source] == LOST_LIMIT) begin
            bound_read_wins = 1'b1;
          end
          if (collector_arbiter_pending[collector][slice][source] &&
              blocked[collector][slice][source] &&
              !arbiter_collector_grant[collector][slice][source] &&
              lost_q[collector][slice][source] < LOST_LIMIT) begin
            write_wins = 1'b1;
          end
        end
      end
    end
  end

  // bank ports
  a_one_access_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      (writeback_operand_write_valid & arbiter_regfile_read_enable) == '0);

  a_no_write_on_urgent_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      (writeback_operand_write_valid & operand_writeback_bank_urgent) == '0);

  for (genvar collector = 0; collector < NUM_COLLECTORS; collector++) begin : g_wait
    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
      for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_source
        a_read_wait_bound :
        assert property (@(posedge clk) disable iff (!rst_n)
            lost_q[collector][slice][source] <= LOST_LIMIT);
      end
    end
  end

  a_grant_only_pending :
  assert property (@(posedge clk) disable iff (!rst_n) grant_without_read == '0);

  // allocation and dispatch
  a_alloc_one_collector :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(arbiter_collector_alloc));

  a_alloc_free_collector :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arbiter_collector_alloc & operand_dispatch_busy & ~dispatch_operand_take) == '0);

  a_alloc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      former_operand_alloc_valid_c0 && !operand_former_ready_c0 |=>
      former_operand_alloc_valid_c0 && $stable(
      former_operand_alloc_c0
  ));

  a_take_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dispatch_operand_take & ~operand_dispatch_complete) == '0);

  a_take_one_per_unit :
  assert property (@(posedge clk) disable iff (!rst_n) take_twice == '0);

  a_complete_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (operand_dispatch_complete & ~operand_dispatch_busy) == '0);

  a_age_total_order :
  assert property (@(posedge clk) disable iff (!rst_n) age_broken == '0);

  if (VARIANT == VARIANT_R) begin : g_variant_r
    logic rows_differ;

    always_comb begin
      rows_differ = 1'b0;
      for (int lane = 1; lane < NUM_LANES; lane++) begin
        if (former_operand_alloc_c0.lane_row[lane] != former_operand_alloc_c0.lane_row[0]) begin
          rows_differ = 1'b1;
        end
      end
    end

    a_rows_uniform :
    assert property (@(posedge clk) disable iff (!rst_n)
        former_operand_alloc_valid_c0 |-> !rows_differ);
  end

  // test plan cover points
  c_read_meets_write :
  cover property (@(posedge clk) disable iff (!rst_n) (collector_arbiter_pending & blocked) != '0);

  c_read_wait_bound :
  cover property (@(posedge clk) disable iff (!rst_n) operand_writeback_bank_urgent != '0);

  c_bound_read_beats_write :
  cover property (@(posedge clk) disable iff (!rst_n) bound_read_wins);

  c_write_beats_read :
  cover property (@(posedge clk) disable iff (!rst_n) write_wins);

  c_alloc_on_take :
  cover property (@(posedge clk) disable iff (!rst_n)
      (arbiter_collector_alloc & dispatch_operand_take) != '0);

  c_single_lane_subwarp :
  cover property (@(posedge clk) disable iff (!rst_n)
      former_operand_alloc_valid_c0 && operand_former_ready_c0 && $onehot(
      former_operand_alloc_c0.lane_valid
  ));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gzws_operand gzws_operand_checker #(
    .NUM_WARPS     (NUM_WARPS),
    .WARP_WIDTH    (WARP_WIDTH),
    .NUM_LANES     (NUM_LANES),
    .NUM_BANKS     (NUM_BANKS),
    .NUM_COLLECTORS(NUM_COLLECTORS),
    .NUM_REGS      (NUM_REGS),
    .VARIANT       (VARIANT)
) u_operand_checker (.*);
