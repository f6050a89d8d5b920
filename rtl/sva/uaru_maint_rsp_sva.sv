// One read response at a time on the merged maintenance response bus.
/* verilator lint_off SYNCASYNCNET */
module uaru_maint_rsp_sva
  import uaru_pkg::*;
(
    // Only the valid bits of the response buses are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       clk,
    input logic       rst_n,
    input maint_rsp_t route_fabric_rsp,
    input maint_rsp_t nexthop_fabric_rsp,
    input maint_rsp_t walk_fabric_rsp,
    input maint_rsp_t leaf_fabric_rsp,
    input maint_rsp_t stats_fabric_rsp
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // MERGE RULE
  // Two responses in one cycle would be ORed into a word that neither requester
  // recognises, and its command would never finish.
  a_one_response :
  assert property ($onehot0(
      {
        route_fabric_rsp.valid,
        nexthop_fabric_rsp.valid,
        walk_fabric_rsp.valid,
        leaf_fabric_rsp.valid,
        stats_fabric_rsp.valid
      }
  ));

endmodule

bind uaru_top uaru_maint_rsp_sva u_uaru_maint_rsp_sva (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .route_fabric_rsp  (route_fabric_rsp),
    .nexthop_fabric_rsp(nexthop_fabric_rsp),
    .walk_fabric_rsp   (walk_fabric_rsp),
    .leaf_fabric_rsp   (leaf_fabric_rsp),
    .stats_fabric_rsp  (stats_fabric_rsp)
);
