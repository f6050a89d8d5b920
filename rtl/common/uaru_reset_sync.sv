// Active-low reset with asynchronous assertion and release on clk.
module uaru_reset_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n
);

  uaru_sync #(
      .Width     (1),
      .Stages    (Stages),
      .ResetValue(1'b0)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n_async),
      .d    (1'b1),
      .q    (rst_n)
  );

endmodule
