module gzws_collector
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_BANKS,
    parameter int NUM_REGS,
    parameter variant_e VARIANT,
    // one read slice per lane in variant C, one for the whole sub-warp in variant R
    localparam int NUM_SLICES = (VARIANT == VARIANT_C) ? NUM_LANES : 1,
    localparam int SOURCE_W = $clog2(NUM_SOURCES),
    `include "gzws_bank_sizes.svh"
    `include "gzws_types.svh"
) (
    input logic clk,
    input logic rst_n,

    // allocation
    input logic arbiter_collector_alloc,
    input subwarp_t former_operand_alloc_c0,
    input logic [NUM_SLICES-1:0][NUM_SOURCES-1:0] arbiter_collector_new_request,
    input logic [NUM_SLICES-1:0][NUM_SOURCES-1:0][BANK_W-1:0] arbiter_collector_new_bank,
    input logic [NUM_SLICES-1:0][NUM_SOURCES-1:0][BANK_ADDR_W-1:0] arbiter_collector_new_address,
    input logic [NUM_SOURCES-1:0][SOURCE_W-1:0] arbiter_collector_new_leader,

    // reads
    output logic   [NUM_SLICES-1:0][NUM_SOURCES-1:0]                  collector_arbiter_pending,
    output logic   [NUM_SLICES-1:0][NUM_SOURCES-1:0][     BANK_W-1:0] collector_arbiter_bank,
    output logic   [NUM_SLICES-1:0][NUM_SOURCES-1:0][BANK_ADDR_W-1:0] collector_arbiter_address,
    output lanes_t                                                    collector_arbiter_lanes,
    input  logic   [NUM_SLICES-1:0][NUM_SOURCES-1:0]                  arbiter_collector_grant,
    input  data_t  [ NUM_LANES-1:0][  NUM_BANKS-1:0]                  regfile_collector_data,

    // dispatch
    output logic                           collector_dispatch_busy,
    output logic                           collector_dispatch_complete,
    output unit_e                          collector_dispatch_unit,
    output dispatch_t                      collector_dispatch_subwarp,
    input  logic                           dispatch_collector_take,
    output source_read_t [NUM_SOURCES-1:0] collector_scoreboard_reads
);

  subwarp_t                                                       subwarp_q;
  logic                                                           busy_q;
  logic       [NUM_SOURCES-1:0][   SOURCE_W-1:0]                  leader_q;
  logic       [ NUM_SLICES-1:0][NUM_SOURCES-1:0]                  pending_q;
  logic       [ NUM_SLICES-1:0][NUM_SOURCES-1:0]                  granted_q;
  logic       [ NUM_SLICES-1:0][NUM_SOURCES-1:0][     BANK_W-1:0] bank_q;
  logic       [ NUM_SLICES-1:0][NUM_SOURCES-1:0][BANK_ADDR_W-1:0] address_q;
  lanes_t     [NUM_SOURCES-1:0]                                   arrived_q;
  lane_data_t [NUM_SOURCES-1:0]                                   operand_q;
  lanes_t     [NUM_SOURCES-1:0]                                   capture;
  lanes_t     [NUM_SOURCES-1:0]                                   arrived_init;
  lane_data_t [NUM_SOURCES-1:0]                                   forward;

  function automatic int slice_of(int lane);
    return (VARIANT == VARIANT_C) ? lane : 0;
  endfunction

  // busy and sub-warp fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q    <= 1'b0;
      subwarp_q <= '0;
      leader_q  <= '0;
    end else begin
      if (arbiter_collector_alloc) begin
        busy_q    <= 1'b1;
        subwarp_q <= former_operand_alloc_c0;
        leader_q  <= arbiter_collector_new_leader;
      end else if (dispatch_collector_take) begin
        busy_q <= 1'b0;
      end
    end
  end

  // read requests, a read leaves pending in its grant cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      granted_q <= '0;
    end else begin
      granted_q <= arbiter_collector_grant;
      if (arbiter_collector_alloc) begin
        pending_q <= arbiter_collector_new_request & ~arbiter_collector_grant;
      end else begin
        pending_q <= pending_q & ~arbiter_collector_grant;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (arbiter_collector_alloc) begin
      bank_q    <= arbiter_collector_new_bank;
      address_q <= arbiter_collector_new_address;
    end
  end

  // words return one cycle after the grant, aliased sources take the leader's data
  always_comb begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        capture[source][lane] = granted_q[slice_of(lane)][leader_q[source]] &&
            subwarp_q.lane_valid[lane];
        forward[source][lane] = regfile_collector_data[lane][bank_q[slice_of(lane)][source]];
        arrived_init[source][lane] = !(former_operand_alloc_c0.src_valid[source] &&
            former_operand_alloc_c0.lane_valid[lane]);
      end
    end
  end

  // an allocation wins over a word returning for the sub-warp taken in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived_q <= '0;
    end else begin
      if (arbiter_collector_alloc) begin
        arrived_q <= arrived_init;
      end else begin
        arrived_q <= arrived_q | capture;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (capture[source][lane]) begin
          operand_q[source][lane] <= forward[source][lane];
        end
      end
    end
  end

  // read requests to the arbiter
  assign collector_arbiter_pending = pending_q;
  assign collector_arbiter_bank = bank_q;
  assign collector_arbiter_address = address_q;
  assign collector_arbiter_lanes = subwarp_q.lane_valid;

  // dispatch view, complete from registered grants, words returning now forwarded from the banks
  assign collector_dispatch_busy = busy_q;
  assign collector_dispatch_complete = busy_q && (&(arrived_q | capture));
  assign collector_dispatch_unit = subwarp_q.unit;

  always_comb begin
    collector_dispatch_subwarp.opcode = subwarp_q.opcode;
    collector_dispatch_subwarp.imm = subwarp_q.imm;
    collector_dispatch_subwarp.pc = subwarp_q.pc;
    collector_dispatch_subwarp.tag = subwarp_q.tag;
    collector_dispatch_subwarp.lane_valid = subwarp_q.lane_valid;
    collector_dispatch_subwarp.lane_row = subwarp_q.lane_row;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (!(subwarp_q.src_valid[source] && subwarp_q.lane_valid[lane])) begin
          collector_dispatch_subwarp.operand[source][lane] = '0;
        end else if (arrived_q[source][lane]) begin
          collector_dispatch_subwarp.operand[source][lane] = operand_q[source][lane];
        end else begin
          collector_dispatch_subwarp.operand[source][lane] = forward[source][lane];
        end
      end
    end
  end

  // sources still unread, for the write-after-read check
  always_comb begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      collector_scoreboard_reads[source].valid = busy_q && subwarp_q.src_valid[source] &&
          !(&(arrived_q[source] | capture[source]));
      collector_scoreboard_reads[source].warp = subwarp_q.warp;
      collector_scoreboard_reads[source].register_index = subwarp_q.src_reg[source];
    end
  end

endmodule
