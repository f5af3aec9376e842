// the package holds classes that are not named after its file, whose members are set and read
// through handles
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
package gzws_lsu_tb_pkg;

  class gzws_lsu_tb_log;
    longint cycle;
    int error_count;
    string first_error;

    function void error(string message);
      if (error_count == 0) first_error = message;
      error_count++;
      if (error_count <= 20) $display("ERROR cycle %0d: %s", cycle, message);
    endfunction

    function void note(string message);
      $display("cycle %0d: %s", cycle, message);
    endfunction
  endclass

  // xorshift64*, so that every stream depends on +seed alone
  class gzws_lsu_tb_random;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'd6364136223846793005 + 64'd1442695040888963407;
      if (state == 0) state = 1;
    endfunction

    function int unsigned next();
      longint unsigned product;
      state   = state ^ (state >> 12);
      state   = state ^ (state << 25);
      state   = state ^ (state >> 27);
      product = state * 64'd2685821657736338717;
      return product[63:32];
    endfunction

    function int range(int low, int high);
      if (high <= low) return low;
      return low + int'(next() % $unsigned(high - low + 1));
    endfunction

    function bit percent(int chance);
      return int'(next() % 100) < chance;
    endfunction
  endclass

endpackage
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
