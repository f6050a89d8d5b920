// Assertions on the next-hop stages.
// Reset is sampled by the clocked disable conditions as well as by the design's flops
/* verilator lint_off SYNCASYNCNET */
module uaru_nexthop_sva
  import uaru_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input slot_t route_slot_s40,
    input logic nexthop_output_valid_s50,
    /* verilator lint_off UNUSEDSIGNAL */
    input result_t nexthop_output_result_s50,  // tag, source, hash and length are not checked here
    /* verilator lint_on UNUSEDSIGNAL */
    input slot_t nexthop_fabric_slot_s50,
    input logic [2:0] done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input acl_out_t acl_s40,  // only the deny and error bits are checked here
    /* verilator lint_on UNUSEDSIGNAL */
    input logic route_error_s40,
    input logic group_read_s41,
    input logic member_read_s45,
    input logic next_hop_read_s47,
    input logic valid_s49,
    input logic key_s49,
    input logic forward_pending_s49,
    input logic next_hop_error_s49
);

  localparam int unsigned Depth = StageResult - StageRouteOut;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // SLOTS
  a_slot_delay :
  assert property (nexthop_fabric_slot_s50.valid |-> nexthop_fabric_slot_s50 == $past(
      route_slot_s40, Depth
  ));
  a_result_is_key :
  assert property (nexthop_output_valid_s50 ==
      (nexthop_fabric_slot_s50.valid && nexthop_fabric_slot_s50.key));

  // RESULT FIELDS
  a_next_hop_only_forward :
  assert property (nexthop_output_valid_s50 && nexthop_output_result_s50.status != RES_FORWARD
      |-> nexthop_output_result_s50.next_hop == '0 && nexthop_output_result_s50.egress_port == '0
      && nexthop_output_result_s50.rewrite_idx == '0 && !nexthop_output_result_s50.drop
      && !nexthop_output_result_s50.punt);
  a_reserved_zero :
  assert property (nexthop_output_valid_s50 |-> nexthop_output_result_s50.reserved_86 == '0
      && !nexthop_output_result_s50.reserved_23);
  a_lookup_error_fields :
  assert property (nexthop_output_valid_s50
      && nexthop_output_result_s50.status == RES_LOOKUP_ERROR
      |-> nexthop_output_result_s50.source == SRC_NONE
      && nexthop_output_result_s50.match_len == '0 && !nexthop_output_result_s50.acl_hit
      && !nexthop_output_result_s50.acl_count && nexthop_output_result_s50.qos == '0
      && nexthop_output_result_s50.rule_id == '0);
  a_rule_fields_need_hit :
  assert property (nexthop_output_valid_s50 && !nexthop_output_result_s50.acl_hit
      |-> !nexthop_output_result_s50.acl_count && nexthop_output_result_s50.rule_id == '0);
  a_redirect_length :
  assert property (nexthop_output_valid_s50 && nexthop_output_result_s50.source == SRC_REDIRECT
      |-> nexthop_output_result_s50.match_len == '0);

  // MERGE
  // A denied key reads no next-hop memory at stages 41, 45 and 47
  logic deny_s40;

  assign deny_s40 = route_slot_s40.valid && route_slot_s40.key && acl_s40.apply
      && acl_s40.action.deny && !acl_s40.error && !route_error_s40;

  a_deny_no_group_read :
  assert property (deny_s40 |-> ##1 !group_read_s41);
  a_deny_no_member_read :
  assert property (deny_s40 |-> ##5 !member_read_s45);
  a_deny_no_next_hop_read :
  assert property (deny_s40 |-> ##7 !next_hop_read_s47);
  a_deny_status :
  assert property (deny_s40 |-> ##10 nexthop_output_result_s50.status == RES_DENY);
  a_acl_error_status :
  assert property (route_slot_s40.valid && route_slot_s40.key && acl_s40.error
      |-> ##10 nexthop_output_result_s50.status == RES_LOOKUP_ERROR);
  a_read_error_is_lookup_error :
  assert property (valid_s49 && key_s49 && forward_pending_s49 && next_hop_error_s49 |=>
      nexthop_output_result_s50.status == RES_LOOKUP_ERROR);

  // MAINTENANCE
  a_one_performer :
  assert property ($onehot0(done_valid));

endmodule

bind uaru_nexthop uaru_nexthop_sva u_nexthop_sva (
    .clk(clk),
    .rst_n(rst_n),
    .route_slot_s40(route_nexthop_out_s40.slot),
    .acl_s40(leaf_nexthop_acl_s40),
    .route_error_s40(route_nexthop_out_s40.route_enable && route_nexthop_out_s40.lookup_error),
    .group_read_s41(group_read_s41),
    .member_read_s45(member_read_s45),
    .next_hop_read_s47(next_hop_read_s47),
    .nexthop_output_valid_s50(nexthop_output_valid_s50),
    .nexthop_output_result_s50(nexthop_output_result_s50),
    .nexthop_fabric_slot_s50(nexthop_fabric_slot_s50),
    .done_valid({group_done.valid, member_done.valid, next_hop_done.valid}),
    .valid_s49(valid_q[49]),
    .key_s49(record_s49.key),
    .forward_pending_s49(record_s49.status == RES_FORWARD),
    .next_hop_error_s49(next_hop_error_s49)
);
