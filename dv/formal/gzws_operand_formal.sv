module gzws_operand_formal
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_BANKS,
    parameter int NUM_COLLECTORS,
    parameter int NUM_REGS,
    parameter variant_e VARIANT,
    // properties asserted: 1 placement, once, fields and allocation, 2 data, 4 progress
    parameter int CHECKS = 7,
    localparam int OPERAND_READS = NUM_COLLECTORS * NUM_SOURCES,
    `include "gzws_bank_sizes.svh"
    `include "gzws_types.svh"
) (
    input logic                                                          clk,
    input logic                                                          alloc_valid,
    input subwarp_t                                                      alloc_subwarp,
    input logic     [NUM_COLLECTORS-1:0]                                 take,
    input logic     [     NUM_LANES-1:0][NUM_BANKS-1:0]                  write_valid,
    input logic     [     NUM_LANES-1:0][NUM_BANKS-1:0][BANK_ADDR_W-1:0] write_address
);

  localparam int COLLECT_BOUND = READ_WAIT_MAX + NUM_COLLECTORS * NUM_SOURCES - 1;
  localparam int NUM_SLICES = (VARIANT == VARIANT_C) ? NUM_LANES : 1;
  localparam int SOURCE_W = $clog2(NUM_SOURCES);

  `include "gzws_bank_of.svh"

  function automatic lanes_t slice_lanes(int slice);
    lanes_t lanes;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lanes[lane] = (VARIANT == VARIANT_R) || lane == slice;
    end
    return lanes;
  endfunction

  // the lowest valid source naming the same register, or the source itself
  function automatic int leader_of(subwarp_t subwarp, int source);
    int leader;
    leader = source;
    for (int earlier = NUM_SOURCES - 1; earlier >= 0; earlier--) begin
      if (earlier < source && subwarp.src_valid[source] && subwarp.src_valid[earlier] &&
          subwarp.src_reg[earlier] == subwarp.src_reg[source]) begin
        leader = earlier;
      end
    end
    return leader;
  endfunction

  logic                                                  started_q = 1'b0;
  logic                                                  rst_n;
  subwarp_t                                              former_operand_alloc_c0;
  logic                                                  operand_former_ready_c0;
  source_read_t [ OPERAND_READS-1:0]                     operand_scoreboard_reads;
  logic         [NUM_COLLECTORS-1:0]                     operand_dispatch_busy;
  logic         [NUM_COLLECTORS-1:0]                     operand_dispatch_complete;
  unit_e        [NUM_COLLECTORS-1:0]                     operand_dispatch_unit;
  dispatch_t    [NUM_COLLECTORS-1:0]                     operand_dispatch_subwarp;
  logic         [NUM_COLLECTORS-1:0][NUM_COLLECTORS-1:0] operand_dispatch_older;
  logic         [     NUM_LANES-1:0][     NUM_BANKS-1:0] operand_writeback_bank_urgent;
  data_t        [     NUM_LANES-1:0][     NUM_BANKS-1:0] write_data;

  // reset in the first cycle only
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // sub-warps as the former sends them, with the fields that place no read tied off
  always_comb begin
    former_operand_alloc_c0 = alloc_subwarp;
    former_operand_alloc_c0.unit = UNIT_ALU;
    former_operand_alloc_c0.opcode = '0;
    former_operand_alloc_c0.imm = '0;
    former_operand_alloc_c0.pc = '0;
    former_operand_alloc_c0.tag = '0;
    former_operand_alloc_c0.tag.warp = alloc_subwarp.warp;
  end

  always_comb begin
    if (alloc_valid) begin
      assume (alloc_subwarp.lane_valid != '0);
      if (VARIANT == VARIANT_R) begin
        for (int lane = 1; lane < NUM_LANES; lane++) begin
          assume (alloc_subwarp.lane_row[lane] == alloc_subwarp.lane_row[0]);
        end
      end
    end
  end

  // dispatch takes complete collectors, writeback keeps off banks held by urgent reads
  always_comb begin
    if (rst_n) begin
      assume ((take & ~operand_dispatch_complete) == '0);
      assume ((write_valid & operand_writeback_bank_urgent) == '0);
    end
  end

  assign write_data = '0;

  gzws_operand #(
      .NUM_WARPS     (NUM_WARPS),
      .WARP_WIDTH    (WARP_WIDTH),
      .NUM_LANES     (NUM_LANES),
      .NUM_BANKS     (NUM_BANKS),
      .NUM_COLLECTORS(NUM_COLLECTORS),
      .NUM_REGS      (NUM_REGS),
      .VARIANT       (VARIANT)
  ) u_operand (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .former_operand_alloc_valid_c0  (alloc_valid),
      .former_operand_alloc_c0        (former_operand_alloc_c0),
      .operand_former_ready_c0        (operand_former_ready_c0),
      .operand_scoreboard_reads       (operand_scoreboard_reads),
      .operand_dispatch_busy          (operand_dispatch_busy),
      .operand_dispatch_complete      (operand_dispatch_complete),
      .operand_dispatch_unit          (operand_dispatch_unit),
      .operand_dispatch_subwarp       (operand_dispatch_subwarp),
      .operand_dispatch_older         (operand_dispatch_older),
      .dispatch_operand_take          (take),
      .writeback_operand_write_valid  (write_valid),
      .writeback_operand_write_address(write_address),
      .writeback_operand_write_data   (write_data),
      .operand_writeback_bank_urgent  (operand_writeback_bank_urgent)
  );

  // each lane's own row, read once, nothing lost
  always_comb begin
    if (rst_n) begin
      if (CHECKS[0]) begin
        a_read_place : assert (&u_operand.u_operand_rows_checker.read_place_ok);
        a_read_once : assert (&u_operand.u_operand_rows_checker.read_once_ok);
        a_read_fields : assert (&u_operand.u_operand_rows_checker.read_fields_ok);
        a_read_alloc : assert (&u_operand.u_operand_rows_checker.read_alloc_ok);
      end
      if (CHECKS[1]) begin
        a_read_data : assert (&u_operand.u_operand_rows_checker.read_data_ok);
      end
      if (CHECKS[2]) begin
        a_read_progress : assert (&u_operand.u_operand_rows_checker.read_progress_ok);
      end
    end
  end

  // invariants of the data proof: each collector's fields, leaders, reads and arrived words
  // against the checker's own record of the same sub-warp
  for (genvar collector = 0; collector < NUM_COLLECTORS; collector++) begin : g_data_lemmas
    subwarp_t                                    held;
    logic                                        busy;
    logic     [NUM_SOURCES-1:0][   SOURCE_W-1:0] leader;
    logic     [ NUM_SLICES-1:0][NUM_SOURCES-1:0] pending;
    logic     [ NUM_SLICES-1:0][NUM_SOURCES-1:0] granted;
    lanes_t   [NUM_SOURCES-1:0]                  arrived;
    logic                                        fields_ok;
    logic                                        reads_ok;
    logic                                        words_ok;

    assign held = u_operand.g_collector[collector].u_collector.subwarp_q;
    assign busy = u_operand.g_collector[collector].u_collector.busy_q;
    assign leader = u_operand.g_collector[collector].u_collector.leader_q;
    assign pending = u_operand.g_collector[collector].u_collector.pending_q;
    assign granted = u_operand.g_collector[collector].u_collector.granted_q;
    assign arrived = u_operand.g_collector[collector].u_collector.arrived_q;

    always_comb begin
      fields_ok = u_operand.u_operand_rows_checker.fields_q[collector] == {
        held.warp, held.src_valid, held.src_reg, held.lane_valid, held.lane_row
      } && u_operand.u_operand_rows_checker.leader_q[collector] == leader;
      reads_ok = 1'b1;
      words_ok = 1'b1;
      for (int source = 0; source < NUM_SOURCES; source++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          automatic int   slice = (VARIANT == VARIANT_C) ? lane : 0;
          automatic logic needed = held.src_valid[source] && held.lane_valid[lane];

          // a needed read is pending, returning or arrived, and a shared source follows its leader
          if (int'(leader[source]) != leader_of(held, source)) begin
            reads_ok = 1'b0;
          end
          if (needed) begin
            if (arrived[source][lane] != arrived[leader[source]][lane] ||
                (int'(leader[source]) == source &&
                 int'(pending[slice][source]) + int'(granted[slice][source]) +
                 int'(arrived[source][lane]) != 1)) begin
              reads_ok = 1'b0;
            end
          end else if (!arrived[source][lane]) begin
            reads_ok = 1'b0;
          end
          if ((pending[slice][source] || granted[slice][source]) &&
              !(held.src_valid[source] && int'(leader[source]) == source &&
                (held.lane_valid & slice_lanes(
                  slice
              )) != '0)) begin
            reads_ok = 1'b0;
          end

          // an arrived word is the one the checker sampled, from the bank of its own row
          if (needed && (arrived[source][lane] !=
                         u_operand.u_operand_rows_checker.sampled_q[collector][source][lane] ||
                         u_operand.g_collector[collector].u_collector.bank_q[slice][source] !=
                         bank_of(
                  held.warp, held.lane_row[lane], held.src_reg[source]
              ) || (arrived[source][lane] &&
                    u_operand.g_collector[collector].u_collector.operand_q[source][lane] !=
                    u_operand.u_operand_rows_checker.value_q[collector][source][lane]))) begin
            words_ok = 1'b0;
          end
        end
      end
    end

    always_comb begin
      if (rst_n && CHECKS[1]) begin
        l_returning : assert (granted == u_operand.u_operand_rows_checker.returning_q[collector]);
        if (busy) begin
          l_fields : assert (fields_ok);
          l_reads : assert (reads_ok);
          l_words : assert (words_ok);
        end else begin
          l_idle : assert (pending == '0 && granted == '0);
        end
      end
    end
  end

  // cases the proof must reach
  logic [NUM_COLLECTORS-1:0] taken_three;
  logic [NUM_COLLECTORS-1:0] taken_shared;
  logic [NUM_COLLECTORS-1:0] taken_rows_differ;
  logic [NUM_COLLECTORS-1:0] taken_late;
  logic [NUM_COLLECTORS-1:0] waited_longest;

  always_comb begin
    for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
      automatic
      logic [NUM_SOURCES-1:0]
      src_valid = u_operand.u_operand_rows_checker.fields_q[collector].src_valid;
      automatic
      reg_t [NUM_SOURCES-1:0]
      src_reg = u_operand.u_operand_rows_checker.fields_q[collector].src_reg;
      automatic
      lane_rows_t
      lane_row = u_operand.u_operand_rows_checker.fields_q[collector].lane_row;
      automatic
      lanes_t
      lane_valid = u_operand.u_operand_rows_checker.fields_q[collector].lane_valid;
      automatic
      logic [$clog2(
COLLECT_BOUND + 1
)-1:0]
      age = u_operand.u_operand_rows_checker.age_q[collector];
      taken_three[collector] = take[collector] && &src_valid && src_reg[0] != src_reg[1] &&
          src_reg[0] != src_reg[2] && src_reg[1] != src_reg[2];
      taken_shared[collector] = take[collector] && src_valid[0] && src_valid[2] &&
          src_reg[0] == src_reg[2];
      taken_rows_differ[collector] = take[collector] && lane_valid[0] && lane_valid[1] &&
          lane_row[0] != lane_row[1];
      taken_late[collector] = take[collector] && age >= READ_WAIT_MAX + 2;
      waited_longest[collector] = operand_dispatch_busy[collector] &&
          !operand_dispatch_complete[collector] && age == COLLECT_BOUND - 1;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_taken_three : cover (taken_three != '0);
      c_taken_shared : cover (taken_shared != '0);
      c_taken_late : cover (taken_late != '0);
      c_refill_on_take : cover ((take & u_operand.arbiter_collector_alloc) != '0);
      c_waited_longest : cover (waited_longest != '0);
      if (VARIANT == VARIANT_C) begin
        c_taken_rows_differ : cover (taken_rows_differ != '0);
      end
    end
  end

endmodule
