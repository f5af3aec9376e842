  // bank of a register, for a module that includes gzws_bank_sizes.svh and gzws_types.svh;
  // every size involved is a power of two

  // only the low bits of each field select the bank
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BANK_W-1:0] bank_of(warp_t warp, row_t row, reg_t register_index);
    return BANK_W'(BANK_W'(register_index) + BANK_W'(warp) + BANK_W'(row));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */
