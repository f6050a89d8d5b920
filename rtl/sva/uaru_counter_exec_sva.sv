// Assertions for the COUNTER_READ executor.
/* verilator lint_off SYNCASYNCNET */
module uaru_counter_exec_sva
  import uaru_pkg::*;
(
    // A checker watches only some fields of the buses it is given
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                         clk,
    input logic                         rst_n,
    input logic                         host_stats_start,
    input logic                         stats_host_done,
    input cmd_status_e                  stats_host_status,
    input logic        [BeatCountW-1:0] stats_host_beats,
    input logic                         stats_cpl_read_valid,
    input logic                         stats_fabric_req_valid,
    input maint_req_t                   stats_fabric_req,
    input logic                         fabric_stats_req_ready,
    input maint_rsp_t                   fabric_req_rsp
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy_q <= 1'b0;
    else if (host_stats_start || stats_host_done) busy_q <= host_stats_start;
  end

  // One command at a time, one completion each
  assert property (@(posedge clk) disable iff (!rst_n) host_stats_start |-> !busy_q);

  assert property (@(posedge clk) disable iff (!rst_n) stats_host_done |-> busy_q);

  assert property (@(posedge clk) disable iff (!rst_n) stats_fabric_req_valid |-> busy_q);

  // The request is held until the fabric takes it
  assert property (@(posedge clk) disable iff (!rst_n)
    stats_fabric_req_valid && !fabric_stats_req_ready |=>
      stats_fabric_req_valid && $stable(
      stats_fabric_req
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
    stats_fabric_req_valid |-> stats_fabric_req.requester == REQ_STATS &&
      mem_is_counter(
      stats_fabric_req.mem
  ) && !stats_fabric_req.write && !stats_fabric_req.raw && !stats_fabric_req.flip);

  // Read data comes with the completion of an OK read, two beats long
  assert property (@(posedge clk) disable iff (!rst_n)
    stats_host_done && stats_host_status == ST_OK |-> stats_cpl_read_valid &&
      stats_host_beats == BeatCountW'(2));

  assert property (@(posedge clk) disable iff (!rst_n)
    stats_host_done && stats_host_status != ST_OK |-> stats_host_beats == BeatCountW'(1));

  assert property (@(posedge clk) disable iff (!rst_n) stats_cpl_read_valid |-> stats_host_done);

endmodule

bind uaru_counter_exec uaru_counter_exec_sva u_uaru_counter_exec_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .host_stats_start      (host_stats_start),
    .stats_host_done       (stats_host_done),
    .stats_host_status     (stats_host_status),
    .stats_host_beats      (stats_host_beats),
    .stats_cpl_read_valid  (stats_cpl_read_valid),
    .stats_fabric_req_valid(stats_fabric_req_valid),
    .stats_fabric_req      (stats_fabric_req),
    .fabric_stats_req_ready(fabric_stats_req_ready),
    .fabric_req_rsp        (fabric_req_rsp)
);
