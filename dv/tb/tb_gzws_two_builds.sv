module tb_gzws_two_builds;

  // the same test on both shipped builds, each against its own reference model
  tb_gzws_top #(
      .NUM_WARPS(16),
      .WARP_WIDTH(64),
      .NUM_LANES(16),
      .NUM_BANKS(4),
      .NUM_COLLECTORS(4),
      .NUM_REGS(64),
      .STACK_DEPTH(16),
      .GROUP_SIZE(16),
      .VARIANT(gzws_pkg::VARIANT_R),
      .STANDALONE(1'b0)
  ) build_r ();

  tb_gzws_top #(
      .NUM_WARPS(16),
      .WARP_WIDTH(64),
      .NUM_LANES(16),
      .NUM_BANKS(4),
      .NUM_COLLECTORS(8),
      .NUM_REGS(64),
      .STACK_DEPTH(16),
      .GROUP_SIZE(4),
      .VARIANT(gzws_pkg::VARIANT_C),
      .STANDALONE(1'b0)
  ) build_c ();

  initial begin
    wait (build_r.test_reported && build_c.test_reported);
    if (build_r.log.error_count == 0 && build_c.log.error_count == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %0d errors on build R, %0d on build C", build_r.log.error_count,
               build_c.log.error_count);
      $finish;
    end
  end

endmodule
