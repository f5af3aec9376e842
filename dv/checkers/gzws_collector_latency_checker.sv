// the histogram is shared by every collector instance, so it lives in a package
/* verilator lint_off DECLFILENAME */
package gzws_collect_latency_pkg;
  localparam int LATENCY_MAX = 255;

  int unsigned histogram[LATENCY_MAX+1];
  int unsigned instances = 0;
  int unsigned reported = 0;

  // latency at or above the given fraction of the samples
  function automatic int percentile(real fraction);
    longint unsigned total;
    longint unsigned rank;
    longint unsigned seen;
    total = 0;
    foreach (histogram[latency]) total += longint'(histogram[latency]);
    if (total == 0) return -1;
    rank = longint'($ceil(fraction * real'(total)));
    if (rank == 0) rank = 1;
    seen = 0;
    foreach (histogram[latency]) begin
      seen += longint'(histogram[latency]);
      if (seen >= rank) return latency;
    end
    return LATENCY_MAX;
  endfunction

  function automatic longint unsigned samples();
    samples = 0;
    foreach (histogram[latency]) samples += longint'(histogram[latency]);
  endfunction

  function automatic int longest();
    longest = -1;
    foreach (histogram[latency]) if (histogram[latency] != 0) longest = latency;
  endfunction

  // the last value of a knob in a kernel file, its includes read in place as the loader does
  function automatic int file_knob(string root, string path, string name, int value, int depth);
    string line;
    string word;
    int number;
    int file;
    if (depth > 8) return value;
    file = $fopen({root, "/", path}, "r");
    if (file == 0) return value;
    forever begin
      if ($fgets(line, file) == 0) break;
      if ($sscanf(line, ".include %s", word) == 1)
        value = file_knob(root, {"dv/tests/cases/", word}, name, value, depth + 1);
      else if ($sscanf(line, ".knob %s %d", word, number) == 2 && word == name) value = number;
    end
    $fclose(file);
    return value;
  endfunction

  // a check is asked for by a kernel knob, or by a plusarg of the same name
  function automatic int kernel_knob(string name);
    string path;
    string root;
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    if (!$value$plusargs("kernel=%s", path)) return -1;
    if (!$value$plusargs("root=%s", root)) root = ".";
    return file_knob(root, path, name, -1, 0);
  endfunction

  // A missed check is named at once and fails the run when the last party closes. A check that
  // a kernel asks for fails when no sub-warp was measured, because that check cannot run.
  function automatic void report();
    int median;
    int tail;
    int median_target;
    int tail_target;
    median = percentile(0.5);
    tail   = percentile(0.99);
    if (samples() > 0)
      $display(
          "collect latency: %0d sub-warps, median %0d, 99th percentile %0d, longest %0d",
          samples(),
          median,
          tail,
          longest()
      );
    median_target = kernel_knob("check_collect_median");
    tail_target   = kernel_knob("check_collect_p99");
    if (median_target >= 0) begin
      $display("FIGURE collect_median=%0d target=%0d %0s", median, median_target,
               median >= 0 && median <= median_target ? "MET" : "MISSED");
      if (median < 0) gzws_run_end_pkg::fail("no collect latency measured for the median check");
      else if (median > median_target)
        gzws_run_end_pkg::miss(
            "collect_median", $sformatf(
            "collect-latency median %0d is above the kernel's check of %0d", median, median_target
            ));
    end
    if (tail_target >= 0) begin
      $display("FIGURE collect_p99=%0d target=%0d %0s", tail, tail_target,
               tail >= 0 && tail <= tail_target ? "MET" : "MISSED");
      if (tail < 0)
        gzws_run_end_pkg::fail("no collect latency measured for the 99th-percentile check");
      else if (tail > tail_target)
        gzws_run_end_pkg::miss("collect_p99", $sformatf(
                               "collect-latency 99th percentile %0d is above the kernel's check of %0d",
                               tail,
                               tail_target
                               ));
    end
  endfunction
endpackage
/* verilator lint_on DECLFILENAME */

module gzws_collector_latency_checker (
    input logic clk,
    input logic rst_n,
    input logic arbiter_collector_alloc,
    input logic collector_dispatch_complete
);
  import gzws_collect_latency_pkg::*;

  logic waiting;
  int   age;
  int   bin;

  assign bin = age > LATENCY_MAX ? LATENCY_MAX : age;

  initial begin
    instances++;
    gzws_run_end_pkg::parties++;
  end

  // a refill in the cycle of a take records the old sub-warp before the new one starts
  always @(posedge clk) begin
    if (rst_n && waiting && collector_dispatch_complete) histogram[bin]++;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= 1'b0;
      age <= 0;
    end else if (arbiter_collector_alloc) begin
      waiting <= 1'b1;
      age <= 1;
    end else if (waiting && collector_dispatch_complete) begin
      waiting <= 1'b0;
    end else if (waiting) begin
      age <= age + 1;
    end
  end

  // the last instance to finish prints the figures of all collectors
  final begin
    reported++;
    if (reported == instances) report();
    gzws_run_end_pkg::close();
  end

endmodule

bind gzws_collector gzws_collector_latency_checker u_collector_latency_checker (.*);
