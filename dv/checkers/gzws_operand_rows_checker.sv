module gzws_operand_rows_checker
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
    localparam int COLLECT_BOUND = READ_WAIT_MAX + NUM_COLLECTORS * NUM_SOURCES - 1,
    localparam int AGE_W = $clog2(COLLECT_BOUND + 1),
    `include "gzws_bank_sizes.svh"
    `include "gzws_types.svh"
) (
    input logic clk,
    input logic rst_n,
    // only the fields that place a read are used
    /* verilator lint_off UNUSEDSIGNAL */
    input subwarp_t former_operand_alloc_c0,
    input dispatch_t [NUM_COLLECTORS-1:0] operand_dispatch_subwarp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_COLLECTORS-1:0] arbiter_collector_alloc,
    input logic [NUM_COLLECTORS-1:0][NUM_SLICES-1:0][NUM_SOURCES-1:0] arbiter_collector_grant,
    input logic [NUM_LANES-1:0][NUM_BANKS-1:0] arbiter_regfile_read_enable,
    input logic [NUM_SLICES-1:0][NUM_BANKS-1:0][BANK_ADDR_W-1:0] arbiter_regfile_read_address,
    input logic [NUM_LANES-1:0][NUM_BANKS-1:0] writeback_operand_write_valid,
    input data_t [NUM_LANES-1:0][NUM_BANKS-1:0] regfile_collector_data,
    input logic [NUM_COLLECTORS-1:0] operand_dispatch_busy,
    input logic [NUM_COLLECTORS-1:0] operand_dispatch_complete,
    input logic [NUM_COLLECTORS-1:0] dispatch_operand_take
);

  typedef struct packed {
    warp_t                  warp;
    logic [NUM_SOURCES-1:0] src_valid;
    reg_t [NUM_SOURCES-1:0] src_reg;
    lanes_t                 lane_valid;
    lane_rows_t             lane_row;
  } fields_t;

  typedef logic [NUM_SOURCES-1:0][$clog2(NUM_SOURCES)-1:0] leaders_t;

  fields_t    [NUM_COLLECTORS-1:0]                                   fields_q;
  fields_t    [NUM_COLLECTORS-1:0]                                   fields_now;
  leaders_t   [NUM_COLLECTORS-1:0]                                   leader_q;
  leaders_t   [NUM_COLLECTORS-1:0]                                   leader_now;
  logic       [NUM_COLLECTORS-1:0][ NUM_SLICES-1:0][NUM_SOURCES-1:0] granted_q;
  logic       [NUM_COLLECTORS-1:0][ NUM_SLICES-1:0][NUM_SOURCES-1:0] returning_q;
  lanes_t     [NUM_COLLECTORS-1:0][NUM_SOURCES-1:0]                  sampled_q;
  lanes_t     [NUM_COLLECTORS-1:0][NUM_SOURCES-1:0]                  sample_now;
  lane_data_t [NUM_COLLECTORS-1:0][NUM_SOURCES-1:0]                  value_q;
  lane_data_t [NUM_COLLECTORS-1:0][NUM_SOURCES-1:0]                  value_now;
  logic       [NUM_COLLECTORS-1:0][      AGE_W-1:0]                  age_q;

  logic       [NUM_COLLECTORS-1:0]                                   read_place_ok;
  logic       [NUM_COLLECTORS-1:0]                                   read_once_ok;
  logic       [NUM_COLLECTORS-1:0]                                   read_data_ok;
  logic       [NUM_COLLECTORS-1:0]                                   read_fields_ok;
  logic       [NUM_COLLECTORS-1:0]                                   read_alloc_ok;
  logic       [NUM_COLLECTORS-1:0]                                   read_progress_ok;

  `include "gzws_bank_of.svh"
  `include "gzws_bank_address.svh"

  function automatic int slice_of(int lane);
    return (VARIANT == VARIANT_C) ? lane : 0;
  endfunction

  // the helpers read a few fields of their records
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fields_t fields_of(subwarp_t subwarp);
    fields_t fields;
    fields.warp = subwarp.warp;
    fields.src_valid = subwarp.src_valid;
    fields.src_reg = subwarp.src_reg;
    fields.lane_valid = subwarp.lane_valid;
    fields.lane_row = subwarp.lane_row;
    return fields;
  endfunction

  // a source naming the register of a lower valid source reads through it
  function automatic leaders_t leaders_of(fields_t fields);
    leaders_t leaders;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      leaders[source] = ($clog2(NUM_SOURCES))'(source);
      for (int lower = NUM_SOURCES - 1; lower >= 0; lower--) begin
        if (lower < source && fields.src_valid[lower] && fields.src_valid[source] &&
            fields.src_reg[lower] == fields.src_reg[source]) begin
          leaders[source] = ($clog2(NUM_SOURCES))'(lower);
        end
      end
    end
    return leaders;
  endfunction

  function automatic logic needs_read(fields_t fields, leaders_t leaders, int slice, int source);
    logic lanes_present;
    lanes_present = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (slice_of(lane) == slice && fields.lane_valid[lane]) begin
        lanes_present = 1'b1;
      end
    end
    return fields.src_valid[source] && int'(leaders[source]) == source && lanes_present;
  endfunction

  function automatic logic [BANK_W-1:0] bank_for(fields_t fields, int lane, int source);
    return bank_of(fields.warp, fields.lane_row[lane], fields.src_reg[source]);
  endfunction

  function automatic logic [BANK_ADDR_W-1:0] address_for(fields_t fields, int lane, int source);
    return bank_address(fields.warp, fields.lane_row[lane], fields.src_reg[source]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // occupant of each collector
  always_comb begin
    for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
      fields_now[collector] = arbiter_collector_alloc[collector] ?
          fields_of(former_operand_alloc_c0) : fields_q[collector];
      leader_now[collector] = arbiter_collector_alloc[collector] ?
          leaders_of(fields_of(former_operand_alloc_c0)) : leader_q[collector];
    end
  end

  always_ff @(posedge clk) begin
    fields_q <= fields_now;
    leader_q <= leader_now;
  end

  // grants, and the words returned one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q   <= '0;
      returning_q <= '0;
      sampled_q   <= '0;
      age_q       <= '0;
    end else begin
      returning_q <= arbiter_collector_grant;
      for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
        if (arbiter_collector_alloc[collector]) begin
          granted_q[collector] <= arbiter_collector_grant[collector];
          sampled_q[collector] <= '0;
          age_q[collector] <= AGE_W'(1);
        end else begin
          granted_q[collector] <= granted_q[collector] | arbiter_collector_grant[collector];
          sampled_q[collector] <= sampled_q[collector] | sample_now[collector];
          if (operand_dispatch_busy[collector] && !operand_dispatch_complete[collector] &&
              age_q[collector] != AGE_W'(COLLECT_BOUND)) begin
            age_q[collector] <= age_q[collector] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
      for (int source = 0; source < NUM_SOURCES; source++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          sample_now[collector][source][lane] = fields_q[collector].lane_valid[lane] &&
              fields_q[collector].src_valid[source] &&
              returning_q[collector][slice_of(lane)][leader_q[collector][source]];
          value_now[collector][source][lane] = sample_now[collector][source][lane] ?
              regfile_collector_data[lane][bank_for(fields_q[collector], lane, source)] :
              value_q[collector][source][lane];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
      value_q[collector] <= value_now[collector];
    end
  end

  // property conditions, one per collector
  always_comb begin
    for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
      fields_t fields;
      fields = fields_now[collector];
      read_place_ok[collector] = 1'b1;
      read_once_ok[collector] = 1'b1;
      read_data_ok[collector] = 1'b1;
      read_fields_ok[collector] = 1'b1;

      // a grant reads the own row of every valid lane, and nothing else happens on that bank
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        for (int source = 0; source < NUM_SOURCES; source++) begin
          if (arbiter_collector_grant[collector][slice][source]) begin
            if (!needs_read(
                    fields, leader_now[collector], slice, source
                ) || (!arbiter_collector_alloc[collector] &&
                      granted_q[collector][slice][source])) begin
              read_once_ok[collector] = 1'b0;
            end
            for (int lane = 0; lane < NUM_LANES; lane++) begin
              if (slice_of(
                      lane
                  ) == slice && fields.lane_valid[lane] &&
                      (!arbiter_regfile_read_enable[lane][bank_for(
                      fields, lane, source
                  )] || writeback_operand_write_valid[lane][bank_for(
                      fields, lane, source
                  )] || arbiter_regfile_read_address[slice][bank_for(
                      fields, lane, source
                  )] != address_for(
                      fields, lane, source
                  ))) begin
                read_place_ok[collector] = 1'b0;
              end
            end
          end
        end
      end

      // a complete collector holds exactly the words its banks returned
      if (operand_dispatch_complete[collector]) begin
        for (int source = 0; source < NUM_SOURCES; source++) begin
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            if (fields_q[collector].src_valid[source] && fields_q[collector].lane_valid[lane]) begin
              if (!(sampled_q[collector][source][lane] || sample_now[collector][source][lane]) ||
                  operand_dispatch_subwarp[collector].operand[source][lane] !=
                  value_now[collector][source][lane]) begin
                read_data_ok[collector] = 1'b0;
              end
            end else if (operand_dispatch_subwarp[collector].operand[source][lane] != '0) begin
              read_data_ok[collector] = 1'b0;
            end
          end
        end
      end

      if (operand_dispatch_busy[collector]) begin
        if (operand_dispatch_subwarp[collector].tag.warp != fields_q[collector].warp ||
            operand_dispatch_subwarp[collector].lane_valid != fields_q[collector].lane_valid) begin
          read_fields_ok[collector] = 1'b0;
        end
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (fields_q[collector].lane_valid[lane] &&
              operand_dispatch_subwarp[collector].lane_row[lane] !=
              fields_q[collector].lane_row[lane]) begin
            read_fields_ok[collector] = 1'b0;
          end
        end
      end
    end
  end

  // nothing is overwritten, and every sub-warp completes within the bound
  assign read_alloc_ok = ~arbiter_collector_alloc | ~operand_dispatch_busy | dispatch_operand_take;

  always_comb begin
    for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
      read_progress_ok[collector] = !operand_dispatch_busy[collector] ||
          operand_dispatch_complete[collector] || age_q[collector] < AGE_W'(COLLECT_BOUND);
    end
  end

`ifndef FORMAL
  /* verilator lint_off SYNCASYNCNET */
  a_read_place :
  assert property (@(posedge clk) disable iff (!rst_n) &read_place_ok);

  a_read_once :
  assert property (@(posedge clk) disable iff (!rst_n) &read_once_ok);

  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) &read_data_ok);

  a_read_fields :
  assert property (@(posedge clk) disable iff (!rst_n) &read_fields_ok);

  a_read_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) &read_alloc_ok);

  a_read_progress :
  assert property (@(posedge clk) disable iff (!rst_n) &read_progress_ok);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

bind gzws_operand gzws_operand_rows_checker #(
    .NUM_WARPS     (NUM_WARPS),
    .WARP_WIDTH    (WARP_WIDTH),
    .NUM_LANES     (NUM_LANES),
    .NUM_BANKS     (NUM_BANKS),
    .NUM_COLLECTORS(NUM_COLLECTORS),
    .NUM_REGS      (NUM_REGS),
    .VARIANT       (VARIANT)
) u_operand_rows_checker (.*);
