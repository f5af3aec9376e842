// Every testbench and probe that prints or checks at the end of a run takes part here. The
// run fails through $fatal in the last final block to close, because $fatal exits at once and
// would keep the final blocks still to run from printing their figures and checks.
package gzws_run_end_pkg;
  int unsigned parties = 0;
  int unsigned closed = 0;
  int unsigned failures = 0;
  string run_name = "run";

  function automatic void fail(string check);
    failures++;
    $display("ERROR at the end of the run: %s", check);
  endfunction

  function automatic void close();
    closed++;
    if (closed == parties && failures != 0) $fatal(1, "%s failed", run_name);
  endfunction
endpackage
