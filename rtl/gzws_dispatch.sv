module gzws_dispatch
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_COLLECTORS,
    parameter int NUM_REGS,
    `include "gzws_types.svh"
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic      [NUM_COLLECTORS-1:0]                     operand_dispatch_busy,
    input  logic      [NUM_COLLECTORS-1:0]                     operand_dispatch_complete,
    input  unit_e     [NUM_COLLECTORS-1:0]                     operand_dispatch_unit,
    input  dispatch_t [NUM_COLLECTORS-1:0]                     operand_dispatch_subwarp,
    input  logic      [NUM_COLLECTORS-1:0][NUM_COLLECTORS-1:0] operand_dispatch_older,
    output logic      [NUM_COLLECTORS-1:0]                     dispatch_operand_take,
    output logic      [NUM_EXEC_UNITS-1:0]                     dispatch_valid,
    input  logic      [NUM_EXEC_UNITS-1:0]                     dispatch_ready,
    output dispatch_t [NUM_EXEC_UNITS-1:0]                     dispatch_subwarp
);

  localparam int DISPATCH_QUEUE_DEPTH = 2;
  localparam int DISPATCH_COUNT_W = $clog2(DISPATCH_QUEUE_DEPTH + 1);

  logic      [NUM_COLLECTORS-1:0]                     lsu_busy;
  logic      [NUM_COLLECTORS-1:0]                     lsu_blocked;
  logic      [NUM_EXEC_UNITS-1:0][NUM_COLLECTORS-1:0] candidate;
  logic      [NUM_EXEC_UNITS-1:0][NUM_COLLECTORS-1:0] oldest;
  logic      [NUM_EXEC_UNITS-1:0]                     queue_push;
  dispatch_t [NUM_EXEC_UNITS-1:0]                     queue_push_data;
  logic      [NUM_EXEC_UNITS-1:0]                     queue_pop;
  logic      [NUM_EXEC_UNITS-1:0]                     queue_empty;
  logic      [NUM_EXEC_UNITS-1:0]                     queue_full;

  // lsu program order within a warp
  // a younger lsu collector of a warp waits for every older one of that warp, complete or not
  always_comb begin
    for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
      lsu_busy[collector] = operand_dispatch_busy[collector] &&
          operand_dispatch_unit[collector] == UNIT_LSU;
    end
    for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
      lsu_blocked[collector] = 1'b0;
      for (int other = 0; other < NUM_COLLECTORS; other++) begin
        if (other != collector && lsu_busy[other] && operand_dispatch_older[other][collector] &&
            operand_dispatch_subwarp[other].tag.warp ==
            operand_dispatch_subwarp[collector].tag.warp) begin
          lsu_blocked[collector] = 1'b1;
        end
      end
    end
  end

  // oldest complete collector per unit
  always_comb begin
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
        candidate[unit][collector] = operand_dispatch_busy[collector] &&
            operand_dispatch_complete[collector] &&
            operand_dispatch_unit[collector] == unit_e'(unit) &&
            !(unit == int'(UNIT_LSU) && lsu_blocked[collector]);
      end
    end
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
        oldest[unit][collector] = candidate[unit][collector];
        for (int other = 0; other < NUM_COLLECTORS; other++) begin
          if (other != collector && candidate[unit][other] &&
              !operand_dispatch_older[collector][other]) begin
            oldest[unit][collector] = 1'b0;
          end
        end
      end
    end
  end

  // take when the unit queue has room, judged from its registered count
  // the payload carries words forwarded from the bank outputs, so only the queue data waits on
  // the RAMs and the take does not
  always_comb begin
    dispatch_operand_take = '0;
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      queue_push[unit] = !queue_full[unit] && oldest[unit] != '0;
      queue_push_data[unit] = '0;
      for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
        if (oldest[unit][collector]) begin
          queue_push_data[unit] = queue_push_data[unit] | operand_dispatch_subwarp[collector];
        end
        if (oldest[unit][collector] && !queue_full[unit]) begin
          dispatch_operand_take[collector] = 1'b1;
        end
      end
    end
  end

  // unit output queues
  for (genvar unit = 0; unit < NUM_EXEC_UNITS; unit++) begin : g_unit
    logic [DISPATCH_COUNT_W-1:0] queue_count;
    logic                        unused_queue_count;

    assign unused_queue_count = ^queue_count;
    assign queue_pop[unit] = dispatch_ready[unit] && !queue_empty[unit];

    gzws_fifo #(
        .T    (dispatch_t),
        .DEPTH(DISPATCH_QUEUE_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (queue_push[unit]),
        .push_data(queue_push_data[unit]),
        .pop      (queue_pop[unit]),
        .pop_data (dispatch_subwarp[unit]),
        .empty    (queue_empty[unit]),
        .full     (queue_full[unit]),
        .count    (queue_count)
    );

    assign dispatch_valid[unit] = !queue_empty[unit];
  end

endmodule
