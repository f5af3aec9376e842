module gzws_bank_arbiter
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
    localparam int SOURCE_W = $clog2(NUM_SOURCES),
    `include "gzws_bank_sizes.svh"
    `include "gzws_types.svh"
) (
    input logic clk,
    input logic rst_n,

    // allocation
    input logic former_operand_alloc_valid_c0,
    // the arbiter needs the warp, sources, lanes and rows only
    /* verilator lint_off UNUSEDSIGNAL */
    input subwarp_t former_operand_alloc_c0,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic operand_former_ready_c0,
    input logic [NUM_COLLECTORS-1:0] dispatch_operand_take,
    input logic [NUM_COLLECTORS-1:0] collector_arbiter_busy,
    output logic [NUM_COLLECTORS-1:0] arbiter_collector_alloc,
    output logic [NUM_SLICES-1:0][NUM_SOURCES-1:0] arbiter_collector_new_request,
    output logic [NUM_SLICES-1:0][NUM_SOURCES-1:0][BANK_W-1:0] arbiter_collector_new_bank,
    output logic [NUM_SLICES-1:0][NUM_SOURCES-1:0][BANK_ADDR_W-1:0] arbiter_collector_new_address,
    output logic [NUM_SOURCES-1:0][SOURCE_W-1:0] arbiter_collector_new_leader,
    output logic [NUM_COLLECTORS-1:0][NUM_COLLECTORS-1:0] operand_dispatch_older,

    // pending reads
    input logic [NUM_COLLECTORS-1:0][NUM_SLICES-1:0][NUM_SOURCES-1:0] collector_arbiter_pending,
    input  logic   [NUM_COLLECTORS-1:0][NUM_SLICES-1:0][NUM_SOURCES-1:0][     BANK_W-1:0] collector_arbiter_bank,
    input  logic   [NUM_COLLECTORS-1:0][NUM_SLICES-1:0][NUM_SOURCES-1:0][BANK_ADDR_W-1:0] collector_arbiter_address,
    input lanes_t [NUM_COLLECTORS-1:0] collector_arbiter_lanes,
    output logic [NUM_COLLECTORS-1:0][NUM_SLICES-1:0][NUM_SOURCES-1:0] arbiter_collector_grant,

    // banks
    input  logic [ NUM_LANES-1:0][NUM_BANKS-1:0]                  writeback_operand_write_valid,
    output logic [ NUM_LANES-1:0][NUM_BANKS-1:0]                  operand_writeback_bank_urgent,
    output logic [ NUM_LANES-1:0][NUM_BANKS-1:0]                  arbiter_regfile_read_enable,
    output logic [NUM_SLICES-1:0][NUM_BANKS-1:0][BANK_ADDR_W-1:0] arbiter_regfile_read_address
);

  // candidates are every source of every collector, then the sources of the arriving sub-warp
  localparam int OLD_CANDIDATES = NUM_COLLECTORS * NUM_SOURCES;
  localparam int NUM_CANDIDATES = OLD_CANDIDATES + NUM_SOURCES;
  localparam int WAIT_W = $clog2(READ_WAIT_MAX + 1);
  localparam logic [WAIT_W-1:0] WAIT_LIMIT = WAIT_W'(READ_WAIT_MAX);

  typedef logic [NUM_CANDIDATES-1:0] candidates_t;

  logic active_q;
  logic [NUM_COLLECTORS-1:0] free;
  logic [NUM_COLLECTORS-1:0] alloc_select;
  logic alloc_fire;
  logic [NUM_COLLECTORS-1:0][NUM_COLLECTORS-1:0] older_q;
  logic [NUM_COLLECTORS-1:0][NUM_SLICES-1:0][NUM_SOURCES-1:0][WAIT_W-1:0] wait_q;
  logic [NUM_COLLECTORS-1:0][NUM_SLICES-1:0][NUM_SOURCES-1:0] urgent;
  lanes_t [NUM_SLICES-1:0] slice_lanes;
  candidates_t [NUM_CANDIDATES-1:0] beaten_by;
  lanes_t [NUM_CANDIDATES-1:0] candidate_lanes;
  candidates_t [NUM_LANES-1:0] lane_candidates;
  candidates_t [NUM_SLICES-1:0][NUM_BANKS-1:0] request;
  candidates_t [NUM_SLICES-1:0][NUM_BANKS-1:0] request_urgent;
  candidates_t [NUM_SLICES-1:0][NUM_BANKS-1:0] blocked;
  candidates_t [NUM_SLICES-1:0][NUM_BANKS-1:0] oldest_read;
  candidates_t [NUM_SLICES-1:0][NUM_BANKS-1:0] oldest_urgent;
  candidates_t [NUM_SLICES-1:0][NUM_BANKS-1:0] pick;
  candidates_t [NUM_SLICES-1:0][NUM_BANKS-1:0] grant;
  logic [NUM_SLICES-1:0][NUM_SOURCES-1:0] new_grant;
  logic [NUM_SOURCES-1:0] new_is_leader;
  lanes_t write_lanes[NUM_BANKS];

  `include "gzws_bank_of.svh"
  `include "gzws_bank_address.svh"

  function automatic int slice_of(int lane);
    return (VARIANT == VARIANT_C) ? lane : 0;
  endfunction

  // ready is held low in the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // allocation, a collector taken this cycle can be refilled in the same cycle
  assign free = ~collector_arbiter_busy | dispatch_operand_take;
  assign alloc_select = free & (~free + 1'b1);
  assign operand_former_ready_c0 = active_q && (free != '0);
  assign alloc_fire = former_operand_alloc_valid_c0 && operand_former_ready_c0;
  assign arbiter_collector_alloc = alloc_fire ? alloc_select : '0;

  // age matrix, the new sub-warp becomes the youngest
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int row = 0; row < NUM_COLLECTORS; row++) begin
        for (int column = 0; column < NUM_COLLECTORS; column++) begin
          older_q[row][column] <= row < column;
        end
      end
    end else if (alloc_fire) begin
      for (int row = 0; row < NUM_COLLECTORS; row++) begin
        for (int column = 0; column < NUM_COLLECTORS; column++) begin
          if (alloc_select[row]) begin
            older_q[row][column] <= 1'b0;
          end else if (alloc_select[column]) begin
            older_q[row][column] <= 1'b1;
          end
        end
      end
    end
  end

  assign operand_dispatch_older = older_q;

  // reads of the arriving sub-warp, a source naming an earlier source's register shares its read
  always_comb begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      arbiter_collector_new_leader[source] = source[SOURCE_W-1:0];
      for (int earlier = NUM_SOURCES - 1; earlier >= 0; earlier--) begin
        if (earlier < source && former_operand_alloc_c0.src_valid[source] &&
            former_operand_alloc_c0.src_valid[earlier] &&
            former_operand_alloc_c0.src_reg[earlier] == former_operand_alloc_c0.src_reg[source]) begin
          arbiter_collector_new_leader[source] = earlier[SOURCE_W-1:0];
        end
      end
      new_is_leader[source] = arbiter_collector_new_leader[source] == source[SOURCE_W-1:0];
    end
  end

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        slice_lanes[slice][lane] = slice_of(lane) == slice;
      end
    end
  end

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int source = 0; source < NUM_SOURCES; source++) begin
        arbiter_collector_new_request[slice][source] =
            former_operand_alloc_c0.src_valid[source] && new_is_leader[source] &&
            (former_operand_alloc_c0.lane_valid & slice_lanes[slice]) != '0;
        arbiter_collector_new_bank[slice][source] = bank_of(
          former_operand_alloc_c0.warp,
          former_operand_alloc_c0.lane_row[slice],
          former_operand_alloc_c0.src_reg[source]
        );
        arbiter_collector_new_address[slice][source] = bank_address(
          former_operand_alloc_c0.warp,
          former_operand_alloc_c0.lane_row[slice],
          former_operand_alloc_c0.src_reg[source]
        );
      end
    end
  end

  // candidate order, older collector first, then lower source
  always_comb begin
    beaten_by = '0;
    for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
      for (int source = 0; source < NUM_SOURCES; source++) begin
        for (int other = 0; other < NUM_COLLECTORS; other++) begin
          for (int other_source = 0; other_source < NUM_SOURCES; other_source++) begin
            beaten_by[collector*NUM_SOURCES+source][other*NUM_SOURCES+other_source] =
                (other != collector) ? older_q[other][collector] : other_source < source;
          end
        end
      end
    end
    for (int source = 0; source < NUM_SOURCES; source++) begin
      for (int other = 0; other < OLD_CANDIDATES; other++) begin
        beaten_by[OLD_CANDIDATES+source][other] = 1'b1;
      end
      for (int other_source = 0; other_source < source; other_source++) begin
        beaten_by[OLD_CANDIDATES+source][OLD_CANDIDATES+other_source] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
      for (int source = 0; source < NUM_SOURCES; source++) begin
        candidate_lanes[collector*NUM_SOURCES+source] = collector_arbiter_lanes[collector];
      end
    end
    for (int source = 0; source < NUM_SOURCES; source++) begin
      candidate_lanes[OLD_CANDIDATES+source] = former_operand_alloc_c0.lane_valid;
    end
  end

  // urgent reads come from registered wait counts only
  always_comb begin
    for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        for (int source = 0; source < NUM_SOURCES; source++) begin
          urgent[collector][slice][source] = collector_arbiter_pending[collector][slice][source] &&
              wait_q[collector][slice][source] == WAIT_LIMIT;
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        write_lanes[bank][lane] = writeback_operand_write_valid[lane][bank];
      end
    end
  end

  // requests per slice and bank
  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
          for (int source = 0; source < NUM_SOURCES; source++) begin
            request[slice][bank][collector*NUM_SOURCES+source] =
                collector_arbiter_pending[collector][slice][source] &&
                collector_arbiter_bank[collector][slice][source] == bank[BANK_W-1:0];
            request_urgent[slice][bank][collector*NUM_SOURCES+source] =
                urgent[collector][slice][source] &&
                collector_arbiter_bank[collector][slice][source] == bank[BANK_W-1:0];
          end
        end
        for (int source = 0; source < NUM_SOURCES; source++) begin
          request[slice][bank][OLD_CANDIDATES+source] = former_operand_alloc_valid_c0 &&
              arbiter_collector_new_request[slice][source] &&
              arbiter_collector_new_bank[slice][source] == bank[BANK_W-1:0];
          request_urgent[slice][bank][OLD_CANDIDATES+source] = 1'b0;
        end
      end
    end
  end

  // reads that a write of this cycle pushes back, kept apart from the urgent flags,
  // which the writeback unit reads before it chooses its writes
  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int candidate = 0; candidate < NUM_CANDIDATES; candidate++) begin
          blocked[slice][bank][candidate] =
              (write_lanes[bank] & candidate_lanes[candidate] & slice_lanes[slice]) != '0;
        end
      end
    end
  end

  // oldest urgent read, else a write, else the oldest read
  // the read choice does not wait for the write valids, which only gate the grant
  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int candidate = 0; candidate < NUM_CANDIDATES; candidate++) begin
          oldest_read[slice][bank][candidate] = request[slice][bank][candidate] &&
              (request[slice][bank] & beaten_by[candidate]) == '0;
          oldest_urgent[slice][bank][candidate] = request_urgent[slice][bank][candidate] &&
              (request_urgent[slice][bank] & beaten_by[candidate]) == '0;
        end
        if (request_urgent[slice][bank] != '0) begin
          pick[slice][bank]  = oldest_urgent[slice][bank];
          grant[slice][bank] = oldest_urgent[slice][bank];
        end else begin
          pick[slice][bank] = oldest_read[slice][bank];
          if ((oldest_read[slice][bank] & blocked[slice][bank]) != '0) begin
            grant[slice][bank] = '0;
          end else begin
            grant[slice][bank] = oldest_read[slice][bank];
          end
        end
      end
    end
  end

  // grants back to the collectors, the arriving sub-warp's go to its new collector
  always_comb begin
    new_grant = '0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int source = 0; source < NUM_SOURCES; source++) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          new_grant[slice][source] |= grant[slice][bank][OLD_CANDIDATES+source];
        end
      end
    end
    for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        for (int source = 0; source < NUM_SOURCES; source++) begin
          arbiter_collector_grant[collector][slice][source] =
              arbiter_collector_alloc[collector] && new_grant[slice][source];
          for (int bank = 0; bank < NUM_BANKS; bank++) begin
            arbiter_collector_grant[collector][slice][source] |=
                grant[slice][bank][collector*NUM_SOURCES+source];
          end
        end
      end
    end
  end

  // wait counters saturate at the bound
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          for (int source = 0; source < NUM_SOURCES; source++) begin
            if (arbiter_collector_alloc[collector]) begin
              wait_q[collector][slice][source] <= WAIT_W'(
                  arbiter_collector_new_request[slice][source] && !new_grant[slice][source]);
            end else if (collector_arbiter_pending[collector][slice][source] &&
                         !arbiter_collector_grant[collector][slice][source]) begin
              if (wait_q[collector][slice][source] != WAIT_LIMIT) begin
                wait_q[collector][slice][source] <= wait_q[collector][slice][source] + 1'b1;
              end
            end else begin
              wait_q[collector][slice][source] <= '0;
            end
          end
        end
      end
    end
  end

  // bank ports, an unaccepted sub-warp may still read, because gating that with ready
  // would put the dispatch take on the RAM enable path; its data is never captured
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int candidate = 0; candidate < NUM_CANDIDATES; candidate++) begin
        lane_candidates[lane][candidate] = candidate_lanes[candidate][lane];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        operand_writeback_bank_urgent[lane][bank] =
            (request_urgent[slice_of(lane)][bank] & lane_candidates[lane]) != '0;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        arbiter_regfile_read_enable[lane][bank] =
            (grant[slice_of(lane)][bank] & lane_candidates[lane]) != '0;
      end
    end
  end

  // the arriving sub-warp's picks settle last, so they select after the mux of waiting reads
  always_comb begin
    logic [BANK_ADDR_W-1:0] waiting_address;
    logic [BANK_ADDR_W-1:0] arriving_address;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        waiting_address  = '0;
        arriving_address = '0;
        for (int collector = 0; collector < NUM_COLLECTORS; collector++) begin
          for (int source = 0; source < NUM_SOURCES; source++) begin
            if (pick[slice][bank][collector*NUM_SOURCES+source]) begin
              waiting_address |= collector_arbiter_address[collector][slice][source];
            end
          end
        end
        for (int source = 0; source < NUM_SOURCES; source++) begin
          if (pick[slice][bank][OLD_CANDIDATES+source]) begin
            arriving_address |= arbiter_collector_new_address[slice][source];
          end
        end
        if (pick[slice][bank][OLD_CANDIDATES+:NUM_SOURCES] != '0) begin
          arbiter_regfile_read_address[slice][bank] = arriving_address;
        end else begin
          arbiter_regfile_read_address[slice][bank] = waiting_address;
        end
      end
    end
  end

endmodule
