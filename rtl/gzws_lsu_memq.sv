module gzws_lsu_memq
  import gzws_pkg::*;
  import gzws_lsu_pkg::*;
#(
    parameter int NUM_WARPS = BUILD_R.num_warps,
    parameter int WARP_WIDTH = BUILD_R.warp_width,
    parameter int NUM_LANES = BUILD_R.num_lanes,
    parameter int NUM_REGS = BUILD_R.num_regs,
    parameter int L1_SETS = 64,
    parameter int L1_WAYS = 4,
    parameter int NUM_MSHRS = 32,
    parameter int MSHR_TARGETS = 8,
    parameter int NUM_SLOTS = 64,
    parameter int MEM_QUEUE_DEPTH = 4,
    `include "gzws_types.svh",
    `include "gzws_lsu_types.svh"
) (
    input logic clk,
    input logic rst_n,

    // requests decided by T
    input  logic         tags_memq_push_valid_t,
    input  mem_request_t tags_memq_push_t,
    output logic         memq_tags_space,

    // memory request port
    output logic         mem_request_valid,
    input  logic         mem_request_ready,
    output mem_request_t mem_request,

    // write acknowledges, registered by the fill unit
    input logic fill_memq_ack_valid,
    input logic fill_memq_ack_error,

    output logic memq_csr_write_error,
    output logic memq_csr_protocol_error,
    output logic memq_csr_busy
);

  localparam int QUEUE_COUNT_W = $clog2(MEM_QUEUE_DEPTH + 1);
  localparam int OUTSTANDING_W = $clog2(WRITES_OUTSTANDING_MAX + 1);
  localparam logic [OUTSTANDING_W-1:0] OUTSTANDING_FULL = OUTSTANDING_W'(WRITES_OUTSTANDING_MAX);

  mem_request_t                     queue_head;
  logic                             queue_empty;
  logic                             queue_full;
  // occupancy is read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [QUEUE_COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             request_sent;
  logic                             write_sent;
  logic                             write_blocked;
  logic                             ack_taken;
  logic                             ack_unexpected;
  logic         [OUTSTANDING_W-1:0] writes_outstanding_q;

  // request queue
  gzws_fifo #(
      .T    (mem_request_t),
      .DEPTH(MEM_QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (tags_memq_push_valid_t),
      .push_data(tags_memq_push_t),
      .pop      (request_sent),
      .pop_data (queue_head),
      .empty    (queue_empty),
      .full     (queue_full),
      .count    (queue_count)
  );

  // T sees space from the registered count, so every push it makes is taken
  assign memq_tags_space = !queue_full;

  // A write at the head waits while the acknowledge count is at its limit. The count only
  // grows by this queue's own writes, so a request once presented is never withdrawn.
  assign write_blocked = queue_head.write && writes_outstanding_q == OUTSTANDING_FULL;
  assign mem_request_valid = !queue_empty && !write_blocked;
  assign mem_request = queue_head;
  assign request_sent = mem_request_valid && mem_request_ready;
  assign write_sent = request_sent && queue_head.write;

  // acknowledge count
  assign ack_unexpected = fill_memq_ack_valid && writes_outstanding_q == '0;
  assign ack_taken = fill_memq_ack_valid && !ack_unexpected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_outstanding_q <= '0;
    end else if (write_sent != ack_taken) begin
      writes_outstanding_q <= write_sent ? writes_outstanding_q + 1'b1 : writes_outstanding_q - 1'b1;
    end
  end

  assign memq_csr_write_error = ack_taken && fill_memq_ack_error;
  assign memq_csr_protocol_error = ack_unexpected;
  assign memq_csr_busy = !queue_empty || writes_outstanding_q != '0;

endmodule
