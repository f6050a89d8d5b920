// Table writer request and response checks.
module uaru_table_writer_sva
  import uaru_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic       [2:0] state_q,
    input logic             host_fabric_req_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input maint_req_t       host_fabric_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             perf_hit,
    input logic             rsp_hit,
    input logic             writer_seq_done
);

  // Lint sees the reset as both synchronous and asynchronous once it
  // is sampled by a disable condition.
  /* verilator lint_off SYNCASYNCNET */
  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StatePerform = 3'd3;
  localparam logic [2:0] StateResponse = 3'd4;

  // Host accesses are reported only while one is outstanding
  assert property (@(posedge clk) disable iff (!rst_n) perf_hit |-> state_q == StatePerform);
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_hit |-> state_q == StateResponse || (state_q == StatePerform && perf_hit));
  assert property (@(posedge clk) disable iff (!rst_n)
    host_fabric_req_valid |-> host_fabric_req.commit == host_fabric_req.write ||
      host_fabric_req.mem == MEM_BARRIER);
  assert property (@(posedge clk) disable iff (!rst_n) writer_seq_done |=> state_q == StateIdle);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind uaru_table_writer uaru_table_writer_sva u_table_writer_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .state_q              (state_q),
    .host_fabric_req_valid(host_fabric_req_valid),
    .host_fabric_req      (host_fabric_req),
    .perf_hit             (perf_hit),
    .rsp_hit              (rsp_hit),
    .writer_seq_done      (writer_seq_done)
);
