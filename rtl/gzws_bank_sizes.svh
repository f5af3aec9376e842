    // register bank sizes, for the middle of a parameter list that declares NUM_WARPS,
    // WARP_WIDTH, NUM_LANES, NUM_BANKS and NUM_REGS
    localparam int BANK_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1,
    localparam int BANK_DEPTH = NUM_WARPS * WARP_WIDTH / NUM_LANES * NUM_REGS / NUM_BANKS,
    localparam int BANK_ADDR_W = $clog2(BANK_DEPTH),
