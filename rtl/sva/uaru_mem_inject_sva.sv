// Assertions on the MEM_INJECT executor.
/* verilator lint_off SYNCASYNCNET */
module uaru_mem_inject_sva
  import uaru_pkg::*;
(
    // A checker watches only some fields of the buses it is given
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                          clk,
    input logic                          rst_n,
    input logic        [            2:0] state_q,
    input cmd_inject_t                   cmd_q,
    input logic                          bad_q,
    input logic                          counter_q,
    input logic        [ MaintDataW-1:0] flip_data_q,
    input logic        [MaintCheckW-1:0] flip_check_q,
    input logic                          inject_fabric_req_valid,
    input maint_req_t                    inject_fabric_req,
    input logic                          fabric_inject_req_ready,
    input logic                          perf_hit,
    input logic                          inject_host_done
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateDecode = 3'd1;
  localparam logic [2:0] StateReadWait = 3'd3;
  localparam logic [2:0] StateWriteWait = 3'd5;

  // FLIP MASK
  // A good command flips exactly one bit, or two with two_bits
  a_flip_count :
  assert property (state_q != StateIdle && state_q != StateDecode && !bad_q |-> $countones(
      {flip_data_q, flip_check_q}
  ) == 32'(cmd_q.two_bits) + 1);

  // ACCESSES
  a_read_raw :
  assert property (inject_fabric_req_valid && !inject_fabric_req.write |->
      inject_fabric_req.raw && !counter_q && !bad_q);
  a_write_commit :
  assert property (inject_fabric_req_valid && inject_fabric_req.write |->
      inject_fabric_req.raw && inject_fabric_req.commit && inject_fabric_req.flip == counter_q &&
      !bad_q);
  a_perf_when_waiting :
  assert property (perf_hit |-> state_q == StateReadWait || state_q == StateWriteWait);
  a_done_pulse :
  assert property (inject_host_done |=> state_q == StateIdle);

endmodule

bind uaru_mem_inject uaru_mem_inject_sva u_mem_inject_sva (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .state_q                (state_q),
    .cmd_q                  (cmd_q),
    .bad_q                  (bad_q),
    .counter_q              (counter_q),
    .flip_data_q            (flip_data_q),
    .flip_check_q           (flip_check_q),
    .inject_fabric_req_valid(inject_fabric_req_valid),
    .inject_fabric_req      (inject_fabric_req),
    .fabric_inject_req_ready(fabric_inject_req_ready),
    .perf_hit               (perf_hit),
    .inject_host_done       (inject_host_done)
);
