// Delay line that carries a host or long-prefix match to the route result stage.
module uaru_match_delay
  import uaru_pkg::*;
  import uaru_trie_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         match_delay_valid_in,
    input  table_match_t match_delay_match_in,
    output logic         delay_match_valid_out,
    output table_match_t delay_match_match_out
);

  logic         valid_q[Depth];
  table_match_t match_q[Depth];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < Depth; i++) valid_q[i] <= 1'b0;
    end else begin
      if (match_delay_valid_in || valid_q[0]) valid_q[0] <= match_delay_valid_in;
      for (int i = 1; i < Depth; i++) begin
        if (valid_q[i-1] || valid_q[i]) valid_q[i] <= valid_q[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (match_delay_valid_in) match_q[0] <= match_delay_match_in;
    for (int i = 1; i < Depth; i++) begin
      if (valid_q[i-1]) match_q[i] <= match_q[i-1];
    end
  end

  assign delay_match_valid_out = valid_q[Depth-1];
  assign delay_match_match_out = match_q[Depth-1];

endmodule
