// One command at a time, executors answer only when asked.
module uaru_cmd_sequencer_sva
  import uaru_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic finish,
    input logic host_intake_pending,
    input logic seq_writer_start,
    input logic writer_seq_done,
    input logic host_route_cmd_valid,
    input logic route_host_done_valid
);

  // Lint sees the reset as both synchronous and asynchronous once it
  // is sampled by a disable condition.
  /* verilator lint_off SYNCASYNCNET */
  logic writer_busy_q;
  logic route_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) writer_busy_q <= 1'b0;
    else if (seq_writer_start || writer_seq_done) writer_busy_q <= seq_writer_start;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) route_busy_q <= 1'b0;
    else if (host_route_cmd_valid || route_host_done_valid) route_busy_q <= !route_host_done_valid;
  end

  assert property (@(posedge clk) disable iff (!rst_n) start |-> !host_intake_pending);
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> host_intake_pending);
  assert property (@(posedge clk) disable iff (!rst_n) writer_seq_done |-> writer_busy_q);
  assert property (@(posedge clk) disable iff (!rst_n) seq_writer_start |-> !writer_busy_q);
  assert property (@(posedge clk) disable iff (!rst_n) route_host_done_valid |-> route_busy_q);
  assert property (@(posedge clk) disable iff (!rst_n) !(writer_busy_q && route_busy_q));
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind uaru_cmd_sequencer uaru_cmd_sequencer_sva u_cmd_sequencer_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .start                (start),
    .finish               (finish),
    .host_intake_pending  (host_intake_pending),
    .seq_writer_start     (seq_writer_start),
    .writer_seq_done      (writer_seq_done),
    .host_route_cmd_valid (host_route_cmd_valid),
    .route_host_done_valid(route_host_done_valid)
);
