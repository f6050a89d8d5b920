// Assertions for the generic FIFO.
/* verilator lint_off SYNCASYNCNET */
module uaru_fifo_sva #(
    parameter  int unsigned Depth  = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic              push,
    input logic              pop,
    input logic              full,
    input logic              empty,
    input logic [CountW-1:0] count
);

  assert property (@(posedge clk) disable iff (!rst_n) !(push && full && !clear));

  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty && !clear));

  assert property (@(posedge clk) disable iff (!rst_n) count <= CountW'(Depth));

  assert property (@(posedge clk) disable iff (!rst_n) !clear && push && !pop |=> count == $past(
      count
  ) + 1'b1);

  assert property (@(posedge clk) disable iff (!rst_n) !clear && pop && !push |=> count == $past(
      count
  ) - 1'b1);

endmodule

bind uaru_fifo uaru_fifo_sva #(
    .Depth(Depth)
) u_uaru_fifo_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(clear),
    .push (push),
    .pop  (pop),
    .full (full),
    .empty(empty),
    .count(count)
);
