// Every testbench and probe that prints or checks at the end of a run takes part here. The
// run fails through $fatal in the last final block to close, because $fatal exits at once and
// would keep the final blocks still to run from printing their figures and checks.
package gzws_run_end_pkg;
  int unsigned parties = 0;
  int unsigned closed = 0;
  int unsigned failures = 0;
  string missed[$];
  string run_name = "run";

  function automatic void fail(string check);
    failures++;
    $display("ERROR at the end of the run: %s", check);
  endfunction

  // A check of a measured figure is missed under its own name, which is the key of its FIGURE
  // line. Only such names can be listed as known failures.
  function automatic void miss(string name, string message);
    $display("MISSED %s: %s", name, message);
    foreach (missed[index]) if (missed[index] == name) return;
    missed.push_back(name);
  endfunction

  // The names of the missed checks are printed on one line only when nothing else failed, and
  // that line is what the run scripts compare with the known-failure list.
  function automatic void close();
    string names;
    closed++;
    if (closed != parties) return;
    if (failures == 0 && missed.size() != 0) begin
      names = "";
      foreach (missed[index]) names = {names, " ", missed[index]};
      $display("RUN MISSED%s", names);
    end
    if (failures != 0 || missed.size() != 0) $fatal(1, "%s failed", run_name);
  endfunction
endpackage
