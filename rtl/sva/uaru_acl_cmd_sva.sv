// Assertions on the ACL command executor handshakes.
/* verilator lint_off SYNCASYNCNET */
module uaru_acl_cmd_sva
  import uaru_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic              clk,
    input logic              rst_n,
    input logic              host_acl_start,
    input logic              acl_host_done,
    input cmd_status_e       acl_host_status,
    input logic              acl_fabric_req_valid,
    input maint_req_t        acl_fabric_req,
    input logic              fabric_acl_req_ready,
    input maint_perf_t       fabric_req_perf,
    input logic        [2:0] state_q,
    input logic              bad_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StatePerform = 3'd3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // COMMAND HANDSHAKE
  a_start_when_idle :
  assert property (host_acl_start |-> state_q == StateIdle);
  a_done_pulse :
  assert property (acl_host_done |=> !acl_host_done);
  a_status_known :
  assert property (acl_host_done |-> acl_host_status == ST_OK || acl_host_status == ST_BAD_COMMAND);

  // FABRIC HANDSHAKE
  a_req_held :
  assert property (acl_fabric_req_valid && !fabric_acl_req_ready |=> acl_fabric_req_valid &&
      $stable(
      acl_fabric_req
  ));
  a_req_is_acl :
  assert property (acl_fabric_req_valid |-> acl_fabric_req.requester == REQ_ACL &&
      acl_fabric_req.write && acl_fabric_req.commit && !acl_fabric_req.raw);
  a_bad_never_posts :
  assert property (acl_fabric_req_valid |-> !bad_q);
  a_perf_expected :
  assert property (fabric_req_perf.valid && fabric_req_perf.requester == REQ_ACL |->
      state_q == StatePerform);

endmodule

bind uaru_acl_cmd uaru_acl_cmd_sva u_acl_cmd_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .host_acl_start      (host_acl_start),
    .acl_host_done       (acl_host_done),
    .acl_host_status     (acl_host_status),
    .acl_fabric_req_valid(acl_fabric_req_valid),
    .acl_fabric_req      (acl_fabric_req),
    .fabric_acl_req_ready(fabric_acl_req_ready),
    .fabric_req_perf     (fabric_req_perf),
    .state_q             (state_q),
    .bad_q               (bad_q)
);
