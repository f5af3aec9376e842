module gzws_operand
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS,
    parameter int WARP_WIDTH,
    parameter int NUM_LANES,
    parameter int NUM_BANKS,
    parameter int NUM_COLLECTORS,
    parameter int NUM_REGS,
    parameter variant_e VARIANT,
    localparam int OPERAND_READS = NUM_COLLECTORS * NUM_SOURCES,
    `include "gzws_bank_sizes.svh"
    `include "gzws_types.svh"
) (
    input logic clk,
    input logic rst_n,

    // allocation from the former
    input  logic     former_operand_alloc_valid_c0,
    input  subwarp_t former_operand_alloc_c0,
    output logic     operand_former_ready_c0,

    // unread sources for the scoreboard
    output source_read_t [OPERAND_READS-1:0] operand_scoreboard_reads,

    // dispatch
    output logic      [NUM_COLLECTORS-1:0]                     operand_dispatch_busy,
    output logic      [NUM_COLLECTORS-1:0]                     operand_dispatch_complete,
    output unit_e     [NUM_COLLECTORS-1:0]                     operand_dispatch_unit,
    output dispatch_t [NUM_COLLECTORS-1:0]                     operand_dispatch_subwarp,
    output logic      [NUM_COLLECTORS-1:0][NUM_COLLECTORS-1:0] operand_dispatch_older,
    input  logic      [NUM_COLLECTORS-1:0]                     dispatch_operand_take,

    // bank writes from writeback
    input  logic  [NUM_LANES-1:0][NUM_BANKS-1:0]                  writeback_operand_write_valid,
    input  logic  [NUM_LANES-1:0][NUM_BANKS-1:0][BANK_ADDR_W-1:0] writeback_operand_write_address,
    input  data_t [NUM_LANES-1:0][NUM_BANKS-1:0]                  writeback_operand_write_data,
    output logic  [NUM_LANES-1:0][NUM_BANKS-1:0]                  operand_writeback_bank_urgent
);

  localparam int NUM_SLICES = (VARIANT == VARIANT_C) ? NUM_LANES : 1;
  localparam int SOURCE_W = $clog2(NUM_SOURCES);

  logic [NUM_COLLECTORS-1:0] arbiter_collector_alloc;
  logic [NUM_SLICES-1:0][NUM_SOURCES-1:0] arbiter_collector_new_request;
  logic [NUM_SLICES-1:0][NUM_SOURCES-1:0][BANK_W-1:0] arbiter_collector_new_bank;
  logic [NUM_SLICES-1:0][NUM_SOURCES-1:0][BANK_ADDR_W-1:0] arbiter_collector_new_address;
  logic [NUM_SOURCES-1:0][SOURCE_W-1:0] arbiter_collector_new_leader;
  logic [NUM_COLLECTORS-1:0][NUM_SLICES-1:0][NUM_SOURCES-1:0] collector_arbiter_pending;
  logic [NUM_COLLECTORS-1:0][NUM_SLICES-1:0][NUM_SOURCES-1:0][BANK_W-1:0] collector_arbiter_bank;
  logic   [NUM_COLLECTORS-1:0][NUM_SLICES-1:0][NUM_SOURCES-1:0][BANK_ADDR_W-1:0] collector_arbiter_address;
  lanes_t [NUM_COLLECTORS-1:0] collector_arbiter_lanes;
  logic [NUM_COLLECTORS-1:0][NUM_SLICES-1:0][NUM_SOURCES-1:0] arbiter_collector_grant;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0] arbiter_regfile_read_enable;
  logic [NUM_SLICES-1:0][NUM_BANKS-1:0][BANK_ADDR_W-1:0] arbiter_regfile_read_address;
  data_t [NUM_LANES-1:0][NUM_BANKS-1:0] regfile_collector_data;

  // collectors
  for (genvar collector = 0; collector < NUM_COLLECTORS; collector++) begin : g_collector
    gzws_collector #(
        .NUM_WARPS (NUM_WARPS),
        .WARP_WIDTH(WARP_WIDTH),
        .NUM_LANES (NUM_LANES),
        .NUM_BANKS (NUM_BANKS),
        .NUM_REGS  (NUM_REGS),
        .VARIANT   (VARIANT)
    ) u_collector (
        .clk                          (clk),
        .rst_n                        (rst_n),
        .arbiter_collector_alloc      (arbiter_collector_alloc[collector]),
        .former_operand_alloc_c0      (former_operand_alloc_c0),
        .arbiter_collector_new_request(arbiter_collector_new_request),
        .arbiter_collector_new_bank   (arbiter_collector_new_bank),
        .arbiter_collector_new_address(arbiter_collector_new_address),
        .arbiter_collector_new_leader (arbiter_collector_new_leader),
        .collector_arbiter_pending    (collector_arbiter_pending[collector]),
        .collector_arbiter_bank       (collector_arbiter_bank[collector]),
        .collector_arbiter_address    (collector_arbiter_address[collector]),
        .collector_arbiter_lanes      (collector_arbiter_lanes[collector]),
        .arbiter_collector_grant      (arbiter_collector_grant[collector]),
        .regfile_collector_data       (regfile_collector_data),
        .collector_dispatch_busy      (operand_dispatch_busy[collector]),
        .collector_dispatch_complete  (operand_dispatch_complete[collector]),
        .collector_dispatch_unit      (operand_dispatch_unit[collector]),
        .collector_dispatch_subwarp   (operand_dispatch_subwarp[collector]),
        .dispatch_collector_take      (dispatch_operand_take[collector]),
        .collector_scoreboard_reads   (operand_scoreboard_reads[collector*NUM_SOURCES+:NUM_SOURCES])
    );
  end

  // allocation, age and bank arbitration
  gzws_bank_arbiter #(
      .NUM_WARPS     (NUM_WARPS),
      .WARP_WIDTH    (WARP_WIDTH),
      .NUM_LANES     (NUM_LANES),
      .NUM_BANKS     (NUM_BANKS),
      .NUM_COLLECTORS(NUM_COLLECTORS),
      .NUM_REGS      (NUM_REGS),
      .VARIANT       (VARIANT)
  ) u_bank_arbiter (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .former_operand_alloc_valid_c0(former_operand_alloc_valid_c0),
      .former_operand_alloc_c0      (former_operand_alloc_c0),
      .operand_former_ready_c0      (operand_former_ready_c0),
      .dispatch_operand_take        (dispatch_operand_take),
      .collector_arbiter_busy       (operand_dispatch_busy),
      .arbiter_collector_alloc      (arbiter_collector_alloc),
      .arbiter_collector_new_request(arbiter_collector_new_request),
      .arbiter_collector_new_bank   (arbiter_collector_new_bank),
      .arbiter_collector_new_address(arbiter_collector_new_address),
      .arbiter_collector_new_leader (arbiter_collector_new_leader),
      .operand_dispatch_older       (operand_dispatch_older),
      .collector_arbiter_pending    (collector_arbiter_pending),
      .collector_arbiter_bank       (collector_arbiter_bank),
      .collector_arbiter_address    (collector_arbiter_address),
      .collector_arbiter_lanes      (collector_arbiter_lanes),
      .arbiter_collector_grant      (arbiter_collector_grant),
      .writeback_operand_write_valid(writeback_operand_write_valid),
      .operand_writeback_bank_urgent(operand_writeback_bank_urgent),
      .arbiter_regfile_read_enable  (arbiter_regfile_read_enable),
      .arbiter_regfile_read_address (arbiter_regfile_read_address)
  );

  // register banks
  gzws_regfile #(
      .NUM_WARPS (NUM_WARPS),
      .WARP_WIDTH(WARP_WIDTH),
      .NUM_LANES (NUM_LANES),
      .NUM_BANKS (NUM_BANKS),
      .NUM_REGS  (NUM_REGS),
      .VARIANT   (VARIANT)
  ) u_regfile (
      .clk                            (clk),
      .writeback_operand_write_valid  (writeback_operand_write_valid),
      .writeback_operand_write_address(writeback_operand_write_address),
      .writeback_operand_write_data   (writeback_operand_write_data),
      .arbiter_regfile_read_enable    (arbiter_regfile_read_enable),
      .arbiter_regfile_read_address   (arbiter_regfile_read_address),
      .regfile_collector_data         (regfile_collector_data)
  );

endmodule
