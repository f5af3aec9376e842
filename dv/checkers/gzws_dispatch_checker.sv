// the assertions sample the asynchronous reset on the clock, as intended
/* verilator lint_off SYNCASYNCNET */
module gzws_dispatch_checker
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_COLLECTORS,
    parameter int NUM_REGS,
    `include "gzws_types.svh"
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic      [NUM_COLLECTORS-1:0]                     operand_dispatch_busy,
    input logic      [NUM_COLLECTORS-1:0]                     operand_dispatch_complete,
    input unit_e     [NUM_COLLECTORS-1:0]                     operand_dispatch_unit,
    input dispatch_t [NUM_COLLECTORS-1:0]                     operand_dispatch_subwarp,
    input logic      [NUM_COLLECTORS-1:0][NUM_COLLECTORS-1:0] operand_dispatch_older,
    input logic      [NUM_COLLECTORS-1:0]                     dispatch_operand_take,
    input logic      [NUM_EXEC_UNITS-1:0]                     dispatch_valid,
    input logic      [NUM_EXEC_UNITS-1:0]                     dispatch_ready,
    input dispatch_t [NUM_EXEC_UNITS-1:0]                     dispatch_subwarp,
    input logic      [NUM_EXEC_UNITS-1:0]                     queue_push,
    input logic      [NUM_EXEC_UNITS-1:0]                     queue_full
);

  localparam int STAMP_W = 32;
  localparam int MODEL_DEPTH = 4;
  localparam int MODEL_INDEX_W = $clog2(MODEL_DEPTH);

  // allocation order, rebuilt from the collector status
  logic [NUM_COLLECTORS-1:0] busy_previous;
  logic [NUM_COLLECTORS-1:0] take_previous;
  logic [NUM_COLLECTORS-1:0] allocated;
  logic [STAMP_W-1:0] stamp_counter;
  logic [STAMP_W-1:0] stamp[NUM_COLLECTORS];
  logic [STAMP_W-1:0] stamp_now[NUM_COLLECTORS];

  logic [NUM_COLLECTORS-1:0] lsu_first;
  logic [NUM_COLLECTORS-1:0] eligible;
  logic [NUM_COLLECTORS-1:0] take_is_oldest;
  logic [NUM_EXEC_UNITS-1:0] unit_has_eligible;
  logic [NUM_EXEC_UNITS-1:0] unit_takes_one;
  logic [NUM_EXEC_UNITS-1:0] unit_took;
  logic older_consistent;
  logic [NUM_COLLECTORS-1:0] lsu_held;

  // expected port order per unit
  dispatch_t expected_entries[NUM_EXEC_UNITS][MODEL_DEPTH];
  logic [NUM_EXEC_UNITS-1:0][MODEL_INDEX_W-1:0] expected_head;
  logic [NUM_EXEC_UNITS-1:0][MODEL_INDEX_W-1:0] expected_tail;
  logic [NUM_EXEC_UNITS-1:0][MODEL_INDEX_W:0] expected_count;
  logic [NUM_EXEC_UNITS-1:0] payload_match;

  always_comb begin
    logic [STAMP_W-1:0] next_stamp;
    next_stamp = stamp_counter;
    for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
      allocated[collector] = operand_dispatch_busy[collector] &&
          (!busy_previous[collector] || take_previous[collector]);
      stamp_now[collector] = allocated[collector] ? next_stamp : stamp[collector];
      if (allocated[collector]) begin
        next_stamp = next_stamp + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_previous <= '0;
      take_previous <= '0;
      stamp_counter <= '0;
    end else begin
      busy_previous <= operand_dispatch_busy;
      take_previous <= dispatch_operand_take;
      stamp_counter <= stamp_counter + STAMP_W'($countones(allocated));
      for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
        stamp[collector] <= stamp_now[collector];
      end
    end
  end

  // eligibility from the stamps
  always_comb begin
    older_consistent = 1'b1;
    for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
      lsu_first[collector] = 1'b1;
      for (int other = 0; other < NUM_COLLECTORS; other++) begin
        if (other != collector && operand_dispatch_busy[other] &&
            operand_dispatch_busy[collector]) begin
          if (operand_dispatch_older[other][collector] !=
              (stamp_now[other] < stamp_now[collector])) begin
            older_consistent = 1'b0;
          end
          if (operand_dispatch_unit[other] == UNIT_LSU &&
              operand_dispatch_subwarp[other].tag.warp ==
              operand_dispatch_subwarp[collector].tag.warp &&
              stamp_now[other] < stamp_now[collector]) begin
            lsu_first[collector] = 1'b0;
          end
        end
      end
      eligible[collector] = operand_dispatch_busy[collector] &&
          operand_dispatch_complete[collector] &&
          (operand_dispatch_unit[collector] != UNIT_LSU || lsu_first[collector]);
    end
    for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
      take_is_oldest[collector] = 1'b1;
      for (int other = 0; other < NUM_COLLECTORS; other++) begin
        if (other != collector && eligible[other] &&
            operand_dispatch_unit[other] == operand_dispatch_unit[collector] &&
            stamp_now[other] < stamp_now[collector]) begin
          take_is_oldest[collector] = 1'b0;
        end
      end
    end
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      logic [NUM_COLLECTORS-1:0] unit_take;
      unit_has_eligible[unit] = 1'b0;
      for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
        unit_take[collector] = dispatch_operand_take[collector] &&
            operand_dispatch_unit[collector] == unit_e'(unit);
        if (eligible[collector] && operand_dispatch_unit[collector] == unit_e'(unit)) begin
          unit_has_eligible[unit] = 1'b1;
        end
      end
      unit_takes_one[unit] = $onehot0(unit_take);
      unit_took[unit] = unit_take != '0;
    end
  end

  // complete lsu collectors behind an incomplete older one of the same warp
  always_comb begin
    for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
      lsu_held[collector] = 1'b0;
      for (int other = 0; other < NUM_COLLECTORS; other++) begin
        if (other != collector && operand_dispatch_busy[other] &&
            !operand_dispatch_complete[other] && operand_dispatch_unit[other] == UNIT_LSU &&
            operand_dispatch_busy[collector] && operand_dispatch_complete[collector] &&
            operand_dispatch_unit[collector] == UNIT_LSU &&
            operand_dispatch_subwarp[other].tag.warp ==
            operand_dispatch_subwarp[collector].tag.warp &&
            stamp_now[other] < stamp_now[collector]) begin
          lsu_held[collector] = 1'b1;
        end
      end
    end
  end

  // reference order at each unit port
  always_comb begin
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      payload_match[unit] = expected_count[unit] != '0 &&
          dispatch_subwarp[unit] == expected_entries[unit][expected_head[unit]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_head  <= '0;
      expected_tail  <= '0;
      expected_count <= '0;
    end else begin
      for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
        logic pushed;
        logic popped;
        pushed = 1'b0;
        popped = dispatch_valid[unit] && dispatch_ready[unit] && expected_count[unit] != '0;
        for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
          if (dispatch_operand_take[collector] &&
              operand_dispatch_unit[collector] == unit_e'(unit)) begin
            expected_entries[unit][expected_tail[unit]] <= operand_dispatch_subwarp[collector];
            pushed = 1'b1;
          end
        end
        if (pushed) begin
          expected_tail[unit] <= expected_tail[unit] + 1'b1;
        end
        if (popped) begin
          expected_head[unit] <= expected_head[unit] + 1'b1;
        end
        expected_count[unit] <= expected_count[unit] + (MODEL_INDEX_W + 1)'(pushed) -
            (MODEL_INDEX_W + 1)'(popped);
      end
    end
  end

  // collector takes
  for (genvar collector = 0; collector < NUM_COLLECTORS; collector++) begin : g_collector
    a_take_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
        dispatch_operand_take[collector] |->
        operand_dispatch_busy[collector] && operand_dispatch_complete[collector])
    else $error("take of a collector that is not complete");

    a_take_oldest :
    assert property (@(posedge clk) disable iff (!rst_n)
        dispatch_operand_take[collector] |-> eligible[collector] && take_is_oldest[collector])
    else $error("take skips an older eligible collector or breaks lsu order in a warp");
  end

  a_older_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) older_consistent)
  else $error("collector age matrix disagrees with allocation order");

  for (genvar unit = 0; unit < NUM_EXEC_UNITS; unit++) begin : g_unit
    a_take_one :
    assert property (@(posedge clk) disable iff (!rst_n) unit_takes_one[unit])
    else $error("two takes for one unit in a cycle");

    a_take_progress :
    assert property (@(posedge clk) disable iff (!rst_n)
        unit_has_eligible[unit] && !queue_full[unit] |-> unit_took[unit])
    else $error("unit queue has room but nothing is taken");

    a_queue_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) queue_push[unit] |-> !queue_full[unit])
    else $error("unit queue written while full");

    // dispatch port
    a_valid_reset :
    assert property (@(posedge clk) !rst_n |-> !dispatch_valid[unit])
    else $error("dispatch valid in reset");

    a_valid_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        dispatch_valid[unit] && !dispatch_ready[unit] |=>
        dispatch_valid[unit] && $stable(
        dispatch_subwarp[unit]
    ))
    else $error("dispatch valid or payload changed before ready");

    a_payload_order :
    assert property (@(posedge clk) disable iff (!rst_n) dispatch_valid[unit] |-> payload_match[unit])
    else $error("dispatch payload differs from the collector taken");

    a_queue_occupancy :
    assert property (@(posedge clk) disable iff (!rst_n)
        dispatch_valid[unit] == (expected_count[unit] != '0))
    else $error("dispatch queue lost or repeated a sub-warp");

    a_payload_lanes :
    assert property (@(posedge clk) disable iff (!rst_n)
        dispatch_valid[unit] |-> dispatch_subwarp[unit].lane_valid != '0)
    else $error("dispatched sub-warp without a valid lane");
  end

  // test plan cover points
  c_lsu_held_for_older :
  cover property (@(posedge clk) disable iff (!rst_n) lsu_held != '0);

endmodule

bind gzws_dispatch gzws_dispatch_checker #(
    .NUM_WARPS     (NUM_WARPS),
    .WARP_WIDTH    (WARP_WIDTH),
    .NUM_LANES     (NUM_LANES),
    .NUM_COLLECTORS(NUM_COLLECTORS),
    .NUM_REGS      (NUM_REGS)
) u_dispatch_checker (.*);
