// sch_fifo assertions
module sch_fifo_checker #(
    parameter integer DEPTH   = 4,
    parameter integer COUNT_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               pop,
    input logic [COUNT_W-1:0] count
);

  // Pop only a held entry
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (count != '0));

  // Push into a full FIFO only while its head leaves
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (push && (count == COUNT_W'(DEPTH))) |-> pop);

  // Keep the count within the depth
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  // Track the count from push and pop
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> count == $past(count) + COUNT_W'($past(push)) - COUNT_W'($past(pop)));

endmodule

bind sch_fifo sch_fifo_checker #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_sch_fifo_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .count(count)
);
