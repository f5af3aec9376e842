// Bound into gzws_top for make lint only. A build is named by its variant, so the top's
// parameters on the command line of a shipped build must equal that build's set in gzws_pkg.
module gzws_build_checker
  import gzws_pkg::*;
#(
    parameter int NUM_WARPS = 0,
    parameter int WARP_WIDTH = 0,
    parameter int NUM_LANES = 0,
    parameter int NUM_BANKS = 0,
    parameter int NUM_COLLECTORS = 0,
    parameter int NUM_REGS = 0,
    parameter int STACK_DEPTH = 0,
    parameter int GROUP_SIZE = 0,
    parameter variant_e VARIANT = VARIANT_R,
    parameter int GROUP_WAIT_LIMIT = 0,
    parameter int CREDIT_WAIT_LIMIT = 0
) ();

  localparam build_config_t GIVEN = '{
      num_warps: NUM_WARPS,
      warp_width: WARP_WIDTH,
      num_lanes: NUM_LANES,
      num_banks: NUM_BANKS,
      num_collectors: NUM_COLLECTORS,
      num_regs: NUM_REGS,
      stack_depth: STACK_DEPTH,
      group_size: GROUP_SIZE,
      variant: VARIANT,
      group_wait_limit: GROUP_WAIT_LIMIT,
      credit_wait_limit: CREDIT_WAIT_LIMIT
  };
  localparam build_config_t SHIPPED = VARIANT == VARIANT_C ? BUILD_C : BUILD_R;

  if (GIVEN != SHIPPED) begin : g_mismatch
    $error(
        "gzws_top is elaborated with %p, the package's build %s is %p",
        GIVEN,
        VARIANT == VARIANT_C ? "C" : "R",
        SHIPPED
    );
  end

endmodule

bind gzws_top gzws_build_checker #(
    .NUM_WARPS        (NUM_WARPS),
    .WARP_WIDTH       (WARP_WIDTH),
    .NUM_LANES        (NUM_LANES),
    .NUM_BANKS        (NUM_BANKS),
    .NUM_COLLECTORS   (NUM_COLLECTORS),
    .NUM_REGS         (NUM_REGS),
    .STACK_DEPTH      (STACK_DEPTH),
    .GROUP_SIZE       (GROUP_SIZE),
    .VARIANT          (VARIANT),
    .GROUP_WAIT_LIMIT (GROUP_WAIT_LIMIT),
    .CREDIT_WAIT_LIMIT(CREDIT_WAIT_LIMIT)
) u_build_checker ();
