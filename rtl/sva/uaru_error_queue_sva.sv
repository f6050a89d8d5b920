// Assertions for an error log queue.
/* verilator lint_off SYNCASYNCNET */
module uaru_error_queue_sva #(
    parameter  int unsigned Depth  = 16,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic              push,
    input logic              merge,
    input logic              drop,
    input logic              pop_head,
    input logic              overflow,
    input logic [CountW-1:0] count
);

  assert property (@(posedge clk) disable iff (!rst_n) count <= CountW'(Depth));

  assert property (@(posedge clk) disable iff (!rst_n) !(push && merge));

  // The newest entry is compared and counted only while the queue holds it
  assert property (@(posedge clk) disable iff (!rst_n) merge |-> count != '0);

  assert property (@(posedge clk) disable iff (!rst_n)
    !clear && push && !pop_head |-> count < CountW'(Depth));

  assert property (@(posedge clk) disable iff (!rst_n)
    drop |-> count == CountW'(Depth) && !pop_head && !clear);

  assert property (@(posedge clk) disable iff (!rst_n) overflow && !clear |=> overflow);

  assert property (@(posedge clk) disable iff (!rst_n) drop |=> overflow);

endmodule

bind uaru_error_queue uaru_error_queue_sva #(
    .Depth(Depth)
) u_uaru_error_queue_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .clear   (clear),
    .push    (push),
    .merge   (merge),
    .drop    (drop),
    .pop_head(pop_head),
    .overflow(overflow),
    .count   (count)
);
