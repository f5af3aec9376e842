module gzws_lsu_fill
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
    `include "gzws_types.svh",
    `include "gzws_lsu_types.svh"
) (
    input logic clk,
    input logic rst_n,

    // memory responses
    input  logic          mem_response_valid,
    output logic          mem_response_ready,
    input  mem_response_t mem_response,

    // MSHR of the fill
    output mshr_t         fill_mshr_index,
    output target_index_t fill_mshr_target_index,
    output logic          fill_mshr_install_valid,
    output logic          fill_mshr_release_valid,
    input  logic          mshr_fill_waiting,
    input  line_t         mshr_fill_line,
    input  way_t          mshr_fill_way,
    input  logic          mshr_fill_no_install,
    input  target_count_t mshr_fill_count,
    input  target_t       mshr_fill_target,

    // install seen by T
    output logic  fill_tags_install_valid,
    output set_t  fill_tags_install_set,
    output way_t  fill_tags_install_way,
    output line_t fill_tags_install_line,
    output logic  fill_tags_install_keep,
    output logic  fill_tags_d_hold,

    // data array
    output logic          fill_data_valid_d,
    output data_request_t fill_data_request_d,

    // write acknowledges
    output logic fill_memq_ack_valid,
    output logic fill_memq_ack_error,

    output logic  fill_csr_read_error,
    output line_t fill_csr_error_line,
    output logic  fill_csr_protocol_error,
    output logic  fill_csr_busy
);

  localparam int SERVED_W = TARGET_COUNT_W + 1;

  typedef logic [SERVED_W-1:0] served_t;

  typedef enum logic [1:0] {
    FILL_IDLE    = 2'd0,
    FILL_CHECK   = 2'd1,
    FILL_INSTALL = 2'd2,
    FILL_SERVE   = 2'd3
  } fill_phase_e;

  // fill register
  fill_phase_e   phase_q;
  mshr_t         mshr_q;
  logic          error_q;
  lane_data_t    line_data_q;
  line_t         line_q;
  way_t          way_q;
  target_count_t served_q;

  logic          response_ready_q;
  logic          d_hold_q;
  logic          ack_valid_q;
  logic          ack_error_q;

  logic          read_take;
  logic          ack_take;
  logic          check;
  logic          drop;
  logic          install;
  logic          serve_phase;
  served_t       served;
  served_t       count;
  logic          serve_target;
  logic          release_entry;
  logic          busy_next;
  logic          d_hold_next;
  lane_data_t    serve_words;

  assign read_take = mem_response_valid && response_ready_q && !mem_response.write;
  assign ack_take = mem_response_valid && response_ready_q && mem_response.write;

  assign check = phase_q == FILL_CHECK;
  assign drop = check && !mshr_fill_waiting;
  assign install = phase_q == FILL_INSTALL;
  assign serve_phase = phase_q == FILL_SERVE;

  // Targets are served one per cycle after the install, which serves target 0. The
  // release is never in the install cycle, because a load can still merge in that cycle.
  assign served = served_t'(served_q);
  assign count = served_t'(mshr_fill_count);
  assign serve_target = serve_phase && served < count;
  assign release_entry = serve_phase && served + 1'b1 >= count;

  assign busy_next = read_take || (phase_q != FILL_IDLE && !drop && !release_entry);

  // The hold is asserted in the cycle before every cycle in which the fill uses D. Until
  // the install cycle has passed, a merge in this cycle can still add a target that the
  // registered count does not show, so the hold assumes one more target there.
  always_comb begin
    unique case (phase_q)
      FILL_IDLE:    d_hold_next = read_take;
      FILL_CHECK:   d_hold_next = mshr_fill_waiting;
      FILL_INSTALL: d_hold_next = count >= served_t'(2);
      default:      d_hold_next = served + served_t'(2) < count;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q          <= FILL_IDLE;
      served_q         <= '0;
      response_ready_q <= 1'b0;
      d_hold_q         <= 1'b0;
    end else begin
      response_ready_q <= !busy_next;
      d_hold_q         <= d_hold_next;
      if (read_take) begin
        phase_q <= FILL_CHECK;
      end else if (drop || release_entry) begin
        phase_q <= FILL_IDLE;
      end else if (check) begin
        phase_q <= FILL_INSTALL;
      end else if (install) begin
        phase_q <= FILL_SERVE;
      end
      if (read_take) begin
        served_q <= '0;
      end else if (install || serve_target) begin
        served_q <= served_q + 1'b1;
      end
    end
  end

  // response fields, and the line and way of the MSHR once checked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_q  <= '0;
      error_q <= 1'b0;
      line_q  <= '0;
      way_q   <= '0;
    end else begin
      if (read_take) begin
        mshr_q  <= mem_response.mshr;
        error_q <= mem_response.error;
      end
      if (check) begin
        line_q <= mshr_fill_line;
        way_q  <= mshr_fill_way;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_take) begin
      line_data_q <= mem_response.data;
    end
  end

  // write acknowledges pass through a register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_valid_q <= 1'b0;
      ack_error_q <= 1'b0;
    end else begin
      ack_valid_q <= ack_take;
      ack_error_q <= ack_take && mem_response.error;
    end
  end

  assign mem_response_ready = response_ready_q;
  assign fill_memq_ack_valid = ack_valid_q;
  assign fill_memq_ack_error = ack_error_q;

  // MSHR access
  assign fill_mshr_index = mshr_q;
  assign fill_mshr_target_index = target_index_t'(served_q);
  assign fill_mshr_install_valid = install;
  assign fill_mshr_release_valid = release_entry;

  // The no-install bit is read in the install cycle itself, so a store that reached T
  // after the response was taken still keeps the line out of the cache.
  assign fill_tags_install_valid = install;
  assign fill_tags_install_set = line_q[SET_W-1:0];
  assign fill_tags_install_way = way_q;
  assign fill_tags_install_line = line_q;
  assign fill_tags_install_keep = !error_q && !mshr_fill_no_install;
  assign fill_tags_d_hold = d_hold_q;

  // install writes every column and serves target 0, later cycles serve from the register
  assign serve_words = error_q ? '0 : line_data_q;
  assign fill_data_valid_d = install || serve_target;

  always_comb begin
    fill_data_request_d             = '0;
    fill_data_request_d.access      = install && !error_q;
    fill_data_request_d.write       = install;
    fill_data_request_d.set         = line_q[SET_W-1:0];
    fill_data_request_d.way         = way_q;
    fill_data_request_d.columns     = '1;
    fill_data_request_d.words       = serve_words;
    fill_data_request_d.serve       = 1'b1;
    fill_data_request_d.serve_words = 1'b1;
    fill_data_request_d.target      = mshr_fill_target;
  end

  assign fill_csr_read_error = install && error_q;
  assign fill_csr_error_line = line_q;
  assign fill_csr_protocol_error = drop;
  assign fill_csr_busy = phase_q != FILL_IDLE;

endmodule
