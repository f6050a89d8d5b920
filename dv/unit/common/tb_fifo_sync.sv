// Generic FIFO at a depth that is not a power of two, and the reset synchronizer.
module tb_fifo_sync (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       clear,
    input  logic       push,
    input  logic [7:0] push_data,
    input  logic       pop,
    output logic [7:0] pop_data,
    output logic       full,
    output logic       empty,
    output logic [2:0] count,
    input  logic       rst_n_async,
    output logic       rst_n_sync
);

  uaru_fifo #(
      .Depth(5),
      .Width(8)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (pop_data),
      .full     (full),
      .empty    (empty),
      .count    (count)
  );

  uaru_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n_async),
      .rst_n      (rst_n_sync)
  );

endmodule
