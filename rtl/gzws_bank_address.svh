  // address of a register in its bank, for a module that includes gzws_bank_sizes.svh and
  // gzws_types.svh; every size involved is a power of two

  function automatic logic [BANK_ADDR_W-1:0] bank_address(warp_t warp, row_t row,
                                                          reg_t register_index);
    logic [BANK_ADDR_W-1:0] warp_row;
    warp_row = (BANK_ADDR_W'(warp) << $clog2(ROWS)) | BANK_ADDR_W'(ROWS > 1 ? row : '0);
    return (warp_row << (REG_W - $clog2(NUM_BANKS))) |
        BANK_ADDR_W'(register_index >> $clog2(NUM_BANKS));
  endfunction
