// Flop chain that brings an asynchronous level into the clk domain.
module uaru_sync #(
    parameter int unsigned Width = 1,
    parameter int unsigned Stages = 2,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [Width-1:0] d,
    output logic [Width-1:0] q
);

  logic [Width-1:0] chain[Stages];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < Stages; i++) chain[i] <= ResetValue;
    end else begin
      chain[0] <= d;
      for (int unsigned i = 1; i < Stages; i++) chain[i] <= chain[i-1];
    end
  end

  assign q = chain[Stages-1];

endmodule
