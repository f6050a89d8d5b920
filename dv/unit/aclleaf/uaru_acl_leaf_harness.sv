// ACL leaf matcher with its event array flattened for the testbench. The
// request enters one stage early, so the lane banks see the slot before the
// access stage as in the top level.
module uaru_acl_leaf_harness
  import uaru_pkg::*;
(
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  acl_walk_out_t                                          walk_leaf_req_s30,
    input  maint_head_t                                            fabric_ram_head,
    input  init_bus_t                                              fabric_ram_init,
    output maint_done_t                                            leaf_fabric_done,
    output maint_rsp_t                                             leaf_fabric_rsp,
    output logic          [AclLeafEccPorts*$bits(ecc_event_t)-1:0] leaf_fabric_ecc_flat,
    output acl_out_t                                               leaf_nexthop_acl_s40
);

  ecc_event_t    ecc[AclLeafEccPorts];
  acl_walk_out_t walk_leaf_req_s31;
  logic          valid_s31;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s31 <= 1'b0;
    else if (walk_leaf_req_s30.key.slot.valid || valid_s31) valid_s31 <= walk_leaf_req_s30.key.slot.valid;
  end

  acl_walk_out_t request_q;

  always_ff @(posedge clk) begin
    if (walk_leaf_req_s30.key.slot.valid) request_q <= walk_leaf_req_s30;
  end

  always_comb begin
    walk_leaf_req_s31 = request_q;
    walk_leaf_req_s31.key.slot.valid = valid_s31;
  end

  for (genvar lane = 0; lane < AclLeafEccPorts; lane++) begin : g_ecc
    assign leaf_fabric_ecc_flat[lane*$bits(ecc_event_t)+:$bits(ecc_event_t)] = ecc[lane];
  end

  uaru_acl_leaf u_acl_leaf (
      .clk                 (clk),
      .rst_n               (rst_n),
      .walk_leaf_slot_s30  (walk_leaf_req_s30.key.slot),
      .walk_leaf_req_s31   (walk_leaf_req_s31),
      .fabric_ram_head     (fabric_ram_head),
      .fabric_ram_init     (fabric_ram_init),
      .leaf_fabric_done    (leaf_fabric_done),
      .leaf_fabric_rsp     (leaf_fabric_rsp),
      .leaf_fabric_ecc     (ecc),
      .leaf_nexthop_acl_s40(leaf_nexthop_acl_s40)
  );

endmodule
