  // register bank mapping, for a module that declares NUM_BANKS, BANK_W and BANK_ADDR_W
  // beside the sizes of gzws_types.svh; every size involved is a power of two

  // only the low bits of each field select the bank
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BANK_W-1:0] bank_of(warp_t warp, row_t row, reg_t register_index);
    return BANK_W'(BANK_W'(register_index) + BANK_W'(warp) + BANK_W'(row));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [BANK_ADDR_W-1:0] bank_address(warp_t warp, row_t row,
                                                          reg_t register_index);
    logic [BANK_ADDR_W-1:0] warp_row;
    warp_row = (BANK_ADDR_W'(warp) << $clog2(ROWS)) | BANK_ADDR_W'(ROWS > 1 ? row : '0);
    return (warp_row << (REG_W - $clog2(NUM_BANKS))) |
        BANK_ADDR_W'(register_index >> $clog2(NUM_BANKS));
  endfunction
