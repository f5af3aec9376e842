module gzws_fifo #(
    parameter type T = logic [31:0],
    parameter int DEPTH = 2,
    localparam int INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  T                   push_data,
    input  logic               pop,
    output T                   pop_data,
    output logic               empty,
    output logic               full,
    output logic [COUNT_W-1:0] count
);

  T                   entries_q    [DEPTH];
  logic [INDEX_W-1:0] read_index_q;
  logic [INDEX_W-1:0] write_index_q;
  logic [COUNT_W-1:0] count_q;
  logic               push_accept;
  logic               pop_accept;

  assign push_accept = push && !full;
  assign pop_accept = pop && !empty;
  assign empty = count_q == '0;
  assign full = count_q == COUNT_W'(DEPTH);
  assign count = count_q;
  assign pop_data = entries_q[read_index_q];

  // storage, no reset needed on data
  always_ff @(posedge clk) begin
    if (push_accept) begin
      entries_q[write_index_q] <= push_data;
    end
  end

  // pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index_q  <= '0;
      write_index_q <= '0;
      count_q       <= '0;
    end else begin
      if (push_accept) begin
        write_index_q <= (write_index_q == INDEX_W'(DEPTH - 1)) ? '0 : write_index_q + 1'b1;
      end
      if (pop_accept) begin
        read_index_q <= (read_index_q == INDEX_W'(DEPTH - 1)) ? '0 : read_index_q + 1'b1;
      end
      if (push_accept != pop_accept) begin
        count_q <= push_accept ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

endmodule
