module gzws_top_queue_charge_checker
  import gzws_pkg::*;
#(
    localparam int QUEUE_COUNT_W = $clog2(FORMER_QUEUE_DEPTH + 1)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [     QUEUE_COUNT_W-1:0] queue_count_q,
    input logic [FORMER_QUEUE_DEPTH-1:0] queue_valid_q,
    input logic                          queue_push,
    input logic                          queue_pop_q
);

  int held;

  // the charge leads the queue by the instruction in S1 and by the pop not yet reported
  assign held = $countones(queue_valid_q) + int'(queue_push) + int'(queue_pop_q);

  a_charge_matches_queue :
  assert property (@(posedge clk) disable iff (!rst_n) int'(queue_count_q) == held)
  else $error("former queue charged %0d entries, holds %0d", queue_count_q, held);

  c_queue_charged_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      int'(queue_count_q) == FORMER_QUEUE_DEPTH && queue_valid_q != '0);

endmodule

bind gzws_top gzws_top_queue_charge_checker u_queue_charge_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .queue_count_q(u_scheduler.queue_count_q),
    .queue_valid_q(u_former.queue_valid_q),
    .queue_push   (u_former.queue_push),
    .queue_pop_q  (u_former.queue_pop_q)
);
