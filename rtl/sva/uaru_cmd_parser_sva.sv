// Parser output hold checks.
module uaru_cmd_parser_sva
  import uaru_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic s_cmd_axis_tready,
    input logic parser_seq_valid,
    input logic seq_parser_ready,
    input cmd_t parser_seq_cmd,
    input logic parser_seq_bad
);

  // Lint sees the reset as both synchronous and asynchronous once it
  // is sampled by a disable condition.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n)
    parser_seq_valid && !seq_parser_ready |=> parser_seq_valid && $stable(
      parser_seq_cmd
  ) && $stable(
      parser_seq_bad
  ));
  assert property (@(posedge clk) disable iff (!rst_n) s_cmd_axis_tready |-> !parser_seq_valid);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind uaru_cmd_parser uaru_cmd_parser_sva u_cmd_parser_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_cmd_axis_tready(s_cmd_axis_tready),
    .parser_seq_valid (parser_seq_valid),
    .seq_parser_ready (seq_parser_ready),
    .parser_seq_cmd   (parser_seq_cmd),
    .parser_seq_bad   (parser_seq_bad)
);
