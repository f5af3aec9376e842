`timescale 1ns / 10ps

module gzws_gate_reset_tb;
  localparam integer NUM_EXEC_UNITS = 4;
  localparam integer RESET_CYCLES = 4;
  localparam integer RUN_CYCLES = 20;
  localparam [31:0] ID_VALUE = 32'h475A_5753;

  reg clk;
  reg rst_n;
  reg apb_psel;
  reg apb_penable;
  wire fetch_ctrl_valid;
  wire fetch_credit_valid;
  wire launch_ready;
  wire [NUM_EXEC_UNITS-1:0] dispatch_valid;
  wire [NUM_EXEC_UNITS-1:0] writeback_ready;
  wire done_valid;
  wire apb_pready;
  wire apb_pslverr;
  wire irq;
  wire [31:0] apb_prdata;
  integer errors;
  integer cycle;

  // payload inputs are tied to zero, payload outputs are left open
  gzws_top dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .fetch_instr_valid (1'b0),
      .fetch_instr       ('0),
      .fetch_ctrl_valid  (fetch_ctrl_valid),
      .fetch_ctrl        (),
      .fetch_credit_valid(fetch_credit_valid),
      .fetch_credit_warp (),
      .launch_valid      (1'b0),
      .launch_ready      (launch_ready),
      .launch_beat       ('0),
      .dispatch_valid    (dispatch_valid),
      .dispatch_ready    ({NUM_EXEC_UNITS{1'b1}}),
      .dispatch_subwarp  (),
      .writeback_valid   ({NUM_EXEC_UNITS{1'b0}}),
      .writeback_ready   (writeback_ready),
      .writeback_record  ('0),
      .done_valid        (done_valid),
      .done              (),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (1'b0),
      .apb_paddr         (12'h000),
      .apb_pwdata        (32'h0),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .irq               (irq)
  );

  wire [NUM_EXEC_UNITS*2+7:0] controls = {
    fetch_ctrl_valid,
    fetch_credit_valid,
    launch_ready,
    dispatch_valid,
    writeback_ready,
    done_valid,
    apb_pready,
    apb_pslverr,
    irq
  };

  always #5 clk = ~clk;

  task check_known(input [8*16-1:0] phase);
    begin
      if (^controls === 1'bx) begin
        $display("cycle %0d, %0s: control outputs unknown %b", cycle, phase, controls);
        errors = errors + 1;
      end
    end
  endtask

  // every flop and RAM word starts unknown, only the reset brings the outputs to known values
  initial begin
    errors = 0;
    cycle = 0;
    clk = 1'b0;
    rst_n = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;

    repeat (RESET_CYCLES) begin
      @(negedge clk);
      cycle = cycle + 1;
      check_known("in reset");
      if (controls !== 0) begin
        $display("cycle %0d: a control output is high in reset %b", cycle, controls);
        errors = errors + 1;
      end
    end

    rst_n = 1'b1;
    repeat (RUN_CYCLES) begin
      @(negedge clk);
      cycle = cycle + 1;
      check_known("after reset");
    end

    // one register read, to see the APB response known as well
    apb_psel = 1'b1;
    @(negedge clk);
    apb_penable = 1'b1;
    while (apb_pready !== 1'b1 && cycle < RESET_CYCLES + RUN_CYCLES + 10) begin
      @(negedge clk);
      cycle = cycle + 1;
      check_known("apb read");
    end
    if (apb_pready !== 1'b1 || apb_pslverr !== 1'b0 || apb_prdata !== ID_VALUE) begin
      $display("apb read of the identity register: pready %b pslverr %b prdata %h", apb_pready,
               apb_pslverr, apb_prdata);
      errors = errors + 1;
    end
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    repeat (2) @(negedge clk);
    check_known("after apb");

    if (errors == 0) $display("PASS gate reset, control outputs known after %0d cycles", cycle);
    else $display("FAIL gate reset, %0d errors", errors);
    $finish;
  end

endmodule
