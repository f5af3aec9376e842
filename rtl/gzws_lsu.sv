module gzws_lsu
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
    `include "gzws_types.svh"
    ,
    `include "gzws_lsu_types.svh"
) (
    input logic clk,
    input logic rst_n,

    // dispatch from the issue stage
    input  logic      dispatch_valid,
    output logic      dispatch_ready,
    input  dispatch_t dispatch_subwarp,

    // writeback to the issue stage
    output logic       writeback_valid,
    input  logic       writeback_ready,
    output writeback_t writeback_record,

    // memory side
    output logic          mem_request_valid,
    input  logic          mem_request_ready,
    output mem_request_t  mem_request,
    input  logic          mem_response_valid,
    output logic          mem_response_ready,
    input  mem_response_t mem_response,

    // registers
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [CSR_ADDR_W-1:0] apb_paddr,
    input  logic [          31:0] apb_pwdata,
    output logic [          31:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,
    output logic                  irq
);

  // configurations the RTL cannot take
  if ((NUM_LANES & (NUM_LANES - 1)) != 0 || (L1_SETS & (L1_SETS - 1)) != 0 ||
      (L1_WAYS & (L1_WAYS - 1)) != 0 || (NUM_MSHRS & (NUM_MSHRS - 1)) != 0 ||
      (NUM_SLOTS & (NUM_SLOTS - 1)) != 0)
  begin : g_power_of_two
    $fatal(1, "NUM_LANES, L1_SETS, L1_WAYS, NUM_MSHRS and NUM_SLOTS must be powers of two");
  end
  if (L1_SETS < 2 || L1_WAYS < 1 || NUM_MSHRS < 2 || MSHR_TARGETS < 1 || NUM_SLOTS < 2 ||
      MEM_QUEUE_DEPTH < 2) begin : g_minimum_sizes
    $fatal(1, "the load-store unit sizes are below the smallest the RTL takes");
  end

`ifndef SYNTHESIS
  if (L1_SETS < 16 || L1_SETS > 128 || L1_WAYS < 2 || L1_WAYS > 8 || L1_SETS * L1_WAYS > 512 ||
      NUM_MSHRS < 4 || NUM_MSHRS > 32 || MSHR_TARGETS < 2 || MSHR_TARGETS > 16 ||
      NUM_SLOTS < 8 || NUM_SLOTS > 128 || MEM_QUEUE_DEPTH < 2 || MEM_QUEUE_DEPTH > 8)
  begin : g_specified_ranges
    $warning("the load-store unit configuration is outside the specified ranges");
  end
`endif

  // accept and address
  logic addr_gather_alloc_valid_a;
  slot_t addr_gather_alloc_slot_a;
  slot_entry_t addr_gather_alloc_entry_a;
  logic addr_gather_offsets_valid_b;
  slot_t addr_gather_offsets_slot_b;
  lane_offsets_t addr_gather_offsets_b;
  logic addr_coalesce_valid_b;
  lsu_subwarp_t addr_coalesce_subwarp_b;
  logic addr_csr_accept_valid;
  lsu_op_e addr_csr_accept_op;
  logic addr_csr_busy;

  // coalescer
  logic coalesce_addr_ready_b;
  logic coalesce_tags_valid_c;
  access_t coalesce_tags_access_c;
  logic coalesce_gather_done_valid_c;
  slot_t coalesce_gather_done_slot_c;
  logic coalesce_csr_illegal;

  // tags
  logic tags_coalesce_ready;
  logic tags_mshr_alloc_valid_t;
  mshr_alloc_t tags_mshr_alloc_t;
  logic tags_mshr_merge_valid_t;
  mshr_t tags_mshr_merge_index_t;
  target_t tags_mshr_merge_target_t;
  logic tags_mshr_no_install_valid_t;
  mshr_t tags_mshr_no_install_index_t;
  logic tags_memq_push_valid_t;
  mem_request_t tags_memq_push_t;
  logic tags_gather_done_valid_t;
  slot_t tags_gather_done_slot_t;
  logic tags_data_valid_d;
  data_request_t tags_data_request_d;
  outcome_e tags_csr_outcome;

  // MSHR file
  logic mshr_tags_free_valid;
  mshr_t mshr_tags_free_index;
  logic mshr_fill_waiting;
  line_t mshr_fill_line;
  way_t mshr_fill_way;
  logic mshr_fill_no_install;
  target_count_t mshr_fill_count;
  target_t mshr_fill_target;
  logic mshr_csr_busy;

  // fill
  mshr_t fill_mshr_index;
  target_index_t fill_mshr_target_index;
  logic fill_mshr_install_valid;
  logic fill_mshr_release_valid;
  logic fill_tags_install_valid;
  set_t fill_tags_install_set;
  way_t fill_tags_install_way;
  line_t fill_tags_install_line;
  logic fill_tags_install_keep;
  logic fill_tags_d_hold;
  logic fill_data_valid_d;
  data_request_t fill_data_request_d;
  logic fill_memq_ack_valid;
  logic fill_memq_ack_error;
  logic fill_csr_read_error;
  line_t fill_csr_error_line;
  logic fill_csr_protocol_error;
  logic fill_csr_busy;

  // data array
  logic data_gather_serve_valid_s;
  serve_t data_gather_serve_s;

  // gather and return
  logic gather_addr_free_valid;
  slot_t gather_addr_free_slot;
  logic gather_csr_busy;

  // request queue
  logic memq_tags_space;
  logic memq_csr_write_error;
  logic memq_csr_protocol_error;
  logic memq_csr_busy;

  // registers
  logic csr_addr_hold;
  logic csr_tags_invalidate;

  gzws_lsu_addr #(
      .NUM_WARPS   (NUM_WARPS),
      .WARP_WIDTH  (WARP_WIDTH),
      .NUM_LANES   (NUM_LANES),
      .NUM_REGS    (NUM_REGS),
      .L1_SETS     (L1_SETS),
      .L1_WAYS     (L1_WAYS),
      .NUM_MSHRS   (NUM_MSHRS),
      .MSHR_TARGETS(MSHR_TARGETS),
      .NUM_SLOTS   (NUM_SLOTS)
  ) u_addr (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .dispatch_valid             (dispatch_valid),
      .dispatch_ready             (dispatch_ready),
      .dispatch_subwarp           (dispatch_subwarp),
      .csr_addr_hold              (csr_addr_hold),
      .addr_gather_alloc_valid_a  (addr_gather_alloc_valid_a),
      .addr_gather_alloc_slot_a   (addr_gather_alloc_slot_a),
      .addr_gather_alloc_entry_a  (addr_gather_alloc_entry_a),
      .addr_gather_offsets_valid_b(addr_gather_offsets_valid_b),
      .addr_gather_offsets_slot_b (addr_gather_offsets_slot_b),
      .addr_gather_offsets_b      (addr_gather_offsets_b),
      .addr_coalesce_valid_b      (addr_coalesce_valid_b),
      .addr_coalesce_subwarp_b    (addr_coalesce_subwarp_b),
      .coalesce_addr_ready_b      (coalesce_addr_ready_b),
      .gather_addr_free_valid     (gather_addr_free_valid),
      .gather_addr_free_slot      (gather_addr_free_slot),
      .addr_csr_accept_valid      (addr_csr_accept_valid),
      .addr_csr_accept_op         (addr_csr_accept_op),
      .addr_csr_busy              (addr_csr_busy)
  );

  gzws_lsu_coalesce #(
      .NUM_WARPS   (NUM_WARPS),
      .WARP_WIDTH  (WARP_WIDTH),
      .NUM_LANES   (NUM_LANES),
      .NUM_REGS    (NUM_REGS),
      .L1_SETS     (L1_SETS),
      .L1_WAYS     (L1_WAYS),
      .NUM_MSHRS   (NUM_MSHRS),
      .MSHR_TARGETS(MSHR_TARGETS),
      .NUM_SLOTS   (NUM_SLOTS)
  ) u_coalesce (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .addr_coalesce_valid_b       (addr_coalesce_valid_b),
      .addr_coalesce_subwarp_b     (addr_coalesce_subwarp_b),
      .coalesce_addr_ready_b       (coalesce_addr_ready_b),
      .coalesce_tags_valid_c       (coalesce_tags_valid_c),
      .coalesce_tags_access_c      (coalesce_tags_access_c),
      .tags_coalesce_ready         (tags_coalesce_ready),
      .coalesce_gather_done_valid_c(coalesce_gather_done_valid_c),
      .coalesce_gather_done_slot_c (coalesce_gather_done_slot_c),
      .coalesce_csr_illegal        (coalesce_csr_illegal)
  );

  gzws_lsu_tags #(
      .NUM_WARPS   (NUM_WARPS),
      .WARP_WIDTH  (WARP_WIDTH),
      .NUM_LANES   (NUM_LANES),
      .NUM_REGS    (NUM_REGS),
      .L1_SETS     (L1_SETS),
      .L1_WAYS     (L1_WAYS),
      .NUM_MSHRS   (NUM_MSHRS),
      .MSHR_TARGETS(MSHR_TARGETS),
      .NUM_SLOTS   (NUM_SLOTS)
  ) u_tags (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .coalesce_tags_valid_c       (coalesce_tags_valid_c),
      .coalesce_tags_access_c      (coalesce_tags_access_c),
      .tags_coalesce_ready         (tags_coalesce_ready),
      .mshr_tags_free_valid        (mshr_tags_free_valid),
      .mshr_tags_free_index        (mshr_tags_free_index),
      .tags_mshr_alloc_valid_t     (tags_mshr_alloc_valid_t),
      .tags_mshr_alloc_t           (tags_mshr_alloc_t),
      .tags_mshr_merge_valid_t     (tags_mshr_merge_valid_t),
      .tags_mshr_merge_index_t     (tags_mshr_merge_index_t),
      .tags_mshr_merge_target_t    (tags_mshr_merge_target_t),
      .tags_mshr_no_install_valid_t(tags_mshr_no_install_valid_t),
      .tags_mshr_no_install_index_t(tags_mshr_no_install_index_t),
      .memq_tags_space             (memq_tags_space),
      .tags_memq_push_valid_t      (tags_memq_push_valid_t),
      .tags_memq_push_t            (tags_memq_push_t),
      .fill_tags_install_valid     (fill_tags_install_valid),
      .fill_tags_install_set       (fill_tags_install_set),
      .fill_tags_install_way       (fill_tags_install_way),
      .fill_tags_install_line      (fill_tags_install_line),
      .fill_tags_install_keep      (fill_tags_install_keep),
      .fill_tags_d_hold            (fill_tags_d_hold),
      .tags_data_valid_d           (tags_data_valid_d),
      .tags_data_request_d         (tags_data_request_d),
      .tags_gather_done_valid_t    (tags_gather_done_valid_t),
      .tags_gather_done_slot_t     (tags_gather_done_slot_t),
      .csr_tags_invalidate         (csr_tags_invalidate),
      .tags_csr_outcome            (tags_csr_outcome)
  );

  gzws_lsu_mshr #(
      .NUM_WARPS   (NUM_WARPS),
      .WARP_WIDTH  (WARP_WIDTH),
      .NUM_LANES   (NUM_LANES),
      .NUM_REGS    (NUM_REGS),
      .L1_SETS     (L1_SETS),
      .L1_WAYS     (L1_WAYS),
      .NUM_MSHRS   (NUM_MSHRS),
      .MSHR_TARGETS(MSHR_TARGETS),
      .NUM_SLOTS   (NUM_SLOTS)
  ) u_mshr (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .mshr_tags_free_valid        (mshr_tags_free_valid),
      .mshr_tags_free_index        (mshr_tags_free_index),
      .tags_mshr_alloc_valid_t     (tags_mshr_alloc_valid_t),
      .tags_mshr_alloc_t           (tags_mshr_alloc_t),
      .tags_mshr_merge_valid_t     (tags_mshr_merge_valid_t),
      .tags_mshr_merge_index_t     (tags_mshr_merge_index_t),
      .tags_mshr_merge_target_t    (tags_mshr_merge_target_t),
      .tags_mshr_no_install_valid_t(tags_mshr_no_install_valid_t),
      .tags_mshr_no_install_index_t(tags_mshr_no_install_index_t),
      .mem_request_valid           (mem_request_valid),
      .mem_request_ready           (mem_request_ready),
      .mem_request                 (mem_request),
      .fill_mshr_index             (fill_mshr_index),
      .fill_mshr_target_index      (fill_mshr_target_index),
      .fill_mshr_install_valid     (fill_mshr_install_valid),
      .fill_mshr_release_valid     (fill_mshr_release_valid),
      .mshr_fill_waiting           (mshr_fill_waiting),
      .mshr_fill_line              (mshr_fill_line),
      .mshr_fill_way               (mshr_fill_way),
      .mshr_fill_no_install        (mshr_fill_no_install),
      .mshr_fill_count             (mshr_fill_count),
      .mshr_fill_target            (mshr_fill_target),
      .mshr_csr_busy               (mshr_csr_busy)
  );

  gzws_lsu_fill #(
      .NUM_WARPS   (NUM_WARPS),
      .WARP_WIDTH  (WARP_WIDTH),
      .NUM_LANES   (NUM_LANES),
      .NUM_REGS    (NUM_REGS),
      .L1_SETS     (L1_SETS),
      .L1_WAYS     (L1_WAYS),
      .NUM_MSHRS   (NUM_MSHRS),
      .MSHR_TARGETS(MSHR_TARGETS),
      .NUM_SLOTS   (NUM_SLOTS)
  ) u_fill (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mem_response_valid     (mem_response_valid),
      .mem_response_ready     (mem_response_ready),
      .mem_response           (mem_response),
      .fill_mshr_index        (fill_mshr_index),
      .fill_mshr_target_index (fill_mshr_target_index),
      .fill_mshr_install_valid(fill_mshr_install_valid),
      .fill_mshr_release_valid(fill_mshr_release_valid),
      .mshr_fill_waiting      (mshr_fill_waiting),
      .mshr_fill_line         (mshr_fill_line),
      .mshr_fill_way          (mshr_fill_way),
      .mshr_fill_no_install   (mshr_fill_no_install),
      .mshr_fill_count        (mshr_fill_count),
      .mshr_fill_target       (mshr_fill_target),
      .fill_tags_install_valid(fill_tags_install_valid),
      .fill_tags_install_set  (fill_tags_install_set),
      .fill_tags_install_way  (fill_tags_install_way),
      .fill_tags_install_line (fill_tags_install_line),
      .fill_tags_install_keep (fill_tags_install_keep),
      .fill_tags_d_hold       (fill_tags_d_hold),
      .fill_data_valid_d      (fill_data_valid_d),
      .fill_data_request_d    (fill_data_request_d),
      .fill_memq_ack_valid    (fill_memq_ack_valid),
      .fill_memq_ack_error    (fill_memq_ack_error),
      .fill_csr_read_error    (fill_csr_read_error),
      .fill_csr_error_line    (fill_csr_error_line),
      .fill_csr_protocol_error(fill_csr_protocol_error),
      .fill_csr_busy          (fill_csr_busy)
  );

  gzws_lsu_data #(
      .NUM_WARPS   (NUM_WARPS),
      .WARP_WIDTH  (WARP_WIDTH),
      .NUM_LANES   (NUM_LANES),
      .NUM_REGS    (NUM_REGS),
      .L1_SETS     (L1_SETS),
      .L1_WAYS     (L1_WAYS),
      .NUM_MSHRS   (NUM_MSHRS),
      .MSHR_TARGETS(MSHR_TARGETS),
      .NUM_SLOTS   (NUM_SLOTS)
  ) u_data (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .tags_data_valid_d        (tags_data_valid_d),
      .tags_data_request_d      (tags_data_request_d),
      .fill_data_valid_d        (fill_data_valid_d),
      .fill_data_request_d      (fill_data_request_d),
      .data_gather_serve_valid_s(data_gather_serve_valid_s),
      .data_gather_serve_s      (data_gather_serve_s)
  );

  gzws_lsu_gather #(
      .NUM_WARPS   (NUM_WARPS),
      .WARP_WIDTH  (WARP_WIDTH),
      .NUM_LANES   (NUM_LANES),
      .NUM_REGS    (NUM_REGS),
      .L1_SETS     (L1_SETS),
      .L1_WAYS     (L1_WAYS),
      .NUM_MSHRS   (NUM_MSHRS),
      .MSHR_TARGETS(MSHR_TARGETS),
      .NUM_SLOTS   (NUM_SLOTS)
  ) u_gather (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .addr_gather_alloc_valid_a   (addr_gather_alloc_valid_a),
      .addr_gather_alloc_slot_a    (addr_gather_alloc_slot_a),
      .addr_gather_alloc_entry_a   (addr_gather_alloc_entry_a),
      .addr_gather_offsets_valid_b (addr_gather_offsets_valid_b),
      .addr_gather_offsets_slot_b  (addr_gather_offsets_slot_b),
      .addr_gather_offsets_b       (addr_gather_offsets_b),
      .coalesce_gather_done_valid_c(coalesce_gather_done_valid_c),
      .coalesce_gather_done_slot_c (coalesce_gather_done_slot_c),
      .tags_gather_done_valid_t    (tags_gather_done_valid_t),
      .tags_gather_done_slot_t     (tags_gather_done_slot_t),
      .data_gather_serve_valid_s   (data_gather_serve_valid_s),
      .data_gather_serve_s         (data_gather_serve_s),
      .writeback_valid             (writeback_valid),
      .writeback_ready             (writeback_ready),
      .writeback_record            (writeback_record),
      .gather_addr_free_valid      (gather_addr_free_valid),
      .gather_addr_free_slot       (gather_addr_free_slot),
      .gather_csr_busy             (gather_csr_busy)
  );

  gzws_lsu_memq #(
      .NUM_WARPS      (NUM_WARPS),
      .WARP_WIDTH     (WARP_WIDTH),
      .NUM_LANES      (NUM_LANES),
      .NUM_REGS       (NUM_REGS),
      .L1_SETS        (L1_SETS),
      .L1_WAYS        (L1_WAYS),
      .NUM_MSHRS      (NUM_MSHRS),
      .MSHR_TARGETS   (MSHR_TARGETS),
      .NUM_SLOTS      (NUM_SLOTS),
      .MEM_QUEUE_DEPTH(MEM_QUEUE_DEPTH)
  ) u_memq (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .tags_memq_push_valid_t (tags_memq_push_valid_t),
      .tags_memq_push_t       (tags_memq_push_t),
      .memq_tags_space        (memq_tags_space),
      .mem_request_valid      (mem_request_valid),
      .mem_request_ready      (mem_request_ready),
      .mem_request            (mem_request),
      .fill_memq_ack_valid    (fill_memq_ack_valid),
      .fill_memq_ack_error    (fill_memq_ack_error),
      .memq_csr_write_error   (memq_csr_write_error),
      .memq_csr_protocol_error(memq_csr_protocol_error),
      .memq_csr_busy          (memq_csr_busy)
  );

  gzws_lsu_csr #(
      .NUM_WARPS      (NUM_WARPS),
      .WARP_WIDTH     (WARP_WIDTH),
      .NUM_LANES      (NUM_LANES),
      .NUM_REGS       (NUM_REGS),
      .L1_SETS        (L1_SETS),
      .L1_WAYS        (L1_WAYS),
      .NUM_MSHRS      (NUM_MSHRS),
      .MSHR_TARGETS   (MSHR_TARGETS),
      .NUM_SLOTS      (NUM_SLOTS),
      .MEM_QUEUE_DEPTH(MEM_QUEUE_DEPTH)
  ) u_csr (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_psel               (apb_psel),
      .apb_penable            (apb_penable),
      .apb_pwrite             (apb_pwrite),
      .apb_paddr              (apb_paddr),
      .apb_pwdata             (apb_pwdata),
      .apb_prdata             (apb_prdata),
      .apb_pready             (apb_pready),
      .apb_pslverr            (apb_pslverr),
      .irq                    (irq),
      .addr_csr_accept_valid  (addr_csr_accept_valid),
      .addr_csr_accept_op     (addr_csr_accept_op),
      .addr_csr_busy          (addr_csr_busy),
      .coalesce_csr_illegal   (coalesce_csr_illegal),
      .tags_csr_outcome       (tags_csr_outcome),
      .fill_csr_read_error    (fill_csr_read_error),
      .fill_csr_error_line    (fill_csr_error_line),
      .fill_csr_protocol_error(fill_csr_protocol_error),
      .fill_csr_busy          (fill_csr_busy),
      .memq_csr_write_error   (memq_csr_write_error),
      .memq_csr_protocol_error(memq_csr_protocol_error),
      .memq_csr_busy          (memq_csr_busy),
      .mshr_csr_busy          (mshr_csr_busy),
      .gather_csr_busy        (gather_csr_busy),
      .csr_addr_hold          (csr_addr_hold),
      .csr_tags_invalidate    (csr_tags_invalidate)
  );

endmodule
