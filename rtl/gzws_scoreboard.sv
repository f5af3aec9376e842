module gzws_scoreboard
  import gzws_pkg::*;
#(
    parameter  int NUM_WARPS,
    parameter  int WARP_WIDTH,
    parameter  int NUM_LANES,
    parameter  int NUM_COLLECTORS,
    parameter  int NUM_REGS,
    localparam int OPERAND_READS  = NUM_COLLECTORS * NUM_SOURCES,
    `include "gzws_types.svh"
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic         [     NUM_WARPS-1:0] ibuf_head_valid,
    input  instr_t       [     NUM_WARPS-1:0] ibuf_head_instr,
    input  logic                              sched_issue_valid_s1,
    // only the warp, unit, destination and count fields of the issue record are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  issue_t                            sched_issue_s1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  source_read_t [  FORMER_READS-1:0] former_scoreboard_reads,
    input  source_read_t [ OPERAND_READS-1:0] operand_scoreboard_reads,
    input  logic         [NUM_EXEC_UNITS-1:0] writeback_scoreboard_taken_valid,
    input  warp_t        [NUM_EXEC_UNITS-1:0] writeback_scoreboard_taken_warp,
    input  logic         [NUM_EXEC_UNITS-1:0] writeback_scoreboard_release_valid,
    input  release_t     [NUM_EXEC_UNITS-1:0] writeback_scoreboard_release,
    input  logic                              launch_warp_start_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  warp_start_t                       launch_warp_start,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [     NUM_WARPS-1:0] scoreboard_sched_pass,
    output logic         [     NUM_WARPS-1:0] scoreboard_sched_long_wait,
    output logic         [     NUM_WARPS-1:0] scoreboard_warp_drained,
    output logic         [     NUM_WARPS-1:0] scoreboard_writeback_owed
);

  localparam int UNREAD_READS = FORMER_READS + OPERAND_READS;
  localparam int RELEASE_COUNT_W = $clog2(NUM_EXEC_UNITS + 1);
  localparam int OUTSTANDING_W = $clog2(
      FORMER_QUEUE_DEPTH * ROWS + LSU_CREDITS + 3 * ALU_CREDITS + 1
  );

  typedef logic [OUTSTANDING_W-1:0] outstanding_t;

  // per-register state is kept as arrays of per-warp rows
  count_t                          count_q            [NUM_WARPS] [NUM_REGS];
  count_t                          count_d            [NUM_WARPS] [NUM_REGS];
  logic         [    NUM_REGS-1:0] count_enable       [NUM_WARPS];
  logic         [    NUM_REGS-1:0] long_q             [NUM_WARPS];
  logic         [    NUM_REGS-1:0] long_d             [NUM_WARPS];
  logic         [    NUM_REGS-1:0] pending            [NUM_WARPS];
  logic         [    NUM_REGS-1:0] release_hit        [NUM_WARPS];
  outstanding_t [   NUM_WARPS-1:0] outstanding_q;
  outstanding_t [   NUM_WARPS-1:0] outstanding_d;
  logic         [   NUM_WARPS-1:0] outstanding_enable;
  outstanding_t [   NUM_WARPS-1:0] owed_q;
  outstanding_t [   NUM_WARPS-1:0] owed_d;
  logic         [   NUM_WARPS-1:0] owed_enable;

  logic                            issue_exec_s1;
  logic                            issue_write_s1;
  logic                            issue_long_s1;
  logic         [   NUM_WARPS-1:0] launch_clear;
  source_read_t [UNREAD_READS-1:0] unread_reads;

  // issue and launch decode
  assign issue_exec_s1  = sched_issue_valid_s1 && is_exec_unit(sched_issue_s1.instr.unit);
  assign issue_write_s1 = issue_exec_s1 && sched_issue_s1.instr.dst_valid;
  assign issue_long_s1  = sched_issue_s1.instr.unit == UNIT_LSU;

  always_comb begin
    launch_clear = '0;
    if (launch_warp_start_valid) begin
      launch_clear[launch_warp_start.warp] = 1'b1;
    end
  end

  // release decode
  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      release_hit[warp] = '0;
    end
    for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
      if (writeback_scoreboard_release_valid[unit] && writeback_scoreboard_release[unit].write) begin
        release_hit[writeback_scoreboard_release[unit].warp][writeback_scoreboard_release[unit].register_index] = 1'b1;
      end
    end
  end

  // pending counts and long-latency flags
  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      for (int register_index = 0; register_index < NUM_REGS; register_index++) begin
        pending[warp][register_index] = count_q[warp][register_index] != '0;
        count_d[warp][register_index] = count_q[warp][register_index] - 1'b1;
        long_d[warp][register_index] = long_q[warp][register_index] &&
            count_q[warp][register_index] != count_t'(1);
      end
      count_enable[warp] = release_hit[warp];
    end

    if (issue_write_s1) begin
      count_d[sched_issue_s1.warp][sched_issue_s1.instr.dst_reg] = sched_issue_s1.count;
      long_d[sched_issue_s1.warp][sched_issue_s1.instr.dst_reg] = issue_long_s1;
      count_enable[sched_issue_s1.warp][sched_issue_s1.instr.dst_reg] = 1'b1;
    end

    if (launch_warp_start_valid) begin
      for (int register_index = 0; register_index < NUM_REGS; register_index++) begin
        count_d[launch_warp_start.warp][register_index] = '0;
      end
      long_d[launch_warp_start.warp] = '0;
      count_enable[launch_warp_start.warp] = '1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        for (int register_index = 0; register_index < NUM_REGS; register_index++) begin
          count_q[warp][register_index] <= '0;
        end
        long_q[warp] <= '0;
      end
    end else begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        for (int register_index = 0; register_index < NUM_REGS; register_index++) begin
          if (count_enable[warp][register_index]) begin
            count_q[warp][register_index] <= count_d[warp][register_index];
            long_q[warp][register_index]  <= long_d[warp][register_index];
          end
        end
      end
    end
  end

  // per-warp counts, sub-warps outstanding until their records retire and records owed
  // until writeback takes them, which is what the idle-record check needs
  function automatic outstanding_t next_count(outstanding_t count, outstanding_t added,
                                              logic [RELEASE_COUNT_W-1:0] removed, logic clear);
    return clear ? '0 : count + added - OUTSTANDING_W'(removed);
  endfunction

  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      logic         [RELEASE_COUNT_W-1:0] returned;
      logic         [RELEASE_COUNT_W-1:0] taken;
      logic                               added;
      outstanding_t                       added_count;
      returned = '0;
      taken = '0;
      for (int unit = 0; unit < NUM_EXEC_UNITS; unit++) begin
        if (writeback_scoreboard_release_valid[unit] &&
            writeback_scoreboard_release[unit].warp == warp_t'(warp)) begin
          returned = returned + 1'b1;
        end
        if (writeback_scoreboard_taken_valid[unit] &&
            writeback_scoreboard_taken_warp[unit] == warp_t'(warp)) begin
          taken = taken + 1'b1;
        end
      end
      added = issue_exec_s1 && sched_issue_s1.warp == warp_t'(warp);
      added_count = added ? OUTSTANDING_W'(sched_issue_s1.count) : '0;
      outstanding_d[warp] =
          next_count(outstanding_q[warp], added_count, returned, launch_clear[warp]);
      outstanding_enable[warp] = added || returned != '0 || launch_clear[warp];
      owed_d[warp] = next_count(owed_q[warp], added_count, taken, launch_clear[warp]);
      owed_enable[warp] = added || taken != '0 || launch_clear[warp];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      owed_q <= '0;
    end else begin
      for (int warp = 0; warp < NUM_WARPS; warp++) begin
        if (outstanding_enable[warp]) begin
          outstanding_q[warp] <= outstanding_d[warp];
        end
        if (owed_enable[warp]) begin
          owed_q[warp] <= owed_d[warp];
        end
      end
    end
  end

  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      scoreboard_warp_drained[warp]   = outstanding_q[warp] == '0;
      scoreboard_writeback_owed[warp] = owed_q[warp] != '0;
    end
  end

  // hazard check of every buffer head
  assign unread_reads = {operand_scoreboard_reads, former_scoreboard_reads};

  always_comb begin
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      instr_t head;
      /* verilator lint_on UNUSEDSIGNAL */
      logic   blocked;
      logic   long_blocked;
      logic   unread;
      head = ibuf_head_instr[warp];
      blocked = 1'b0;
      long_blocked = 1'b0;
      unread = 1'b0;

      for (int source = 0; source < NUM_SOURCES; source++) begin
        if (head.src_valid[source]) begin
          blocked = blocked || pending[warp][head.src_reg[source]];
          long_blocked = long_blocked || long_q[warp][head.src_reg[source]];
        end
      end

      if (head.dst_valid) begin
        blocked = blocked || pending[warp][head.dst_reg];
        long_blocked = long_blocked || long_q[warp][head.dst_reg];
      end

      // the destination must not overwrite a source that an older instruction has yet to read
      for (int read = 0; read < UNREAD_READS; read++) begin
        if (unread_reads[read].valid && unread_reads[read].warp == warp_t'(warp) &&
            unread_reads[read].register_index == head.dst_reg) begin
          unread = 1'b1;
        end
      end
      blocked = blocked || (head.dst_valid && unread);

      scoreboard_sched_pass[warp] = !is_exec_unit(head.unit) || !blocked;
      scoreboard_sched_long_wait[warp] = ibuf_head_valid[warp] && is_exec_unit(head.unit) &&
          long_blocked;
    end
  end

endmodule
