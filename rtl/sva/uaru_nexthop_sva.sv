// Assertions on the next-hop stages.
// Reset is sampled by the clocked disable conditions as well as by the design's flops
/* verilator lint_off SYNCASYNCNET */
module uaru_nexthop_sva
  import uaru_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input slot_t route_slot_s42,
    input logic nexthop_output_valid_s53,
    /* verilator lint_off UNUSEDSIGNAL */
    input result_t nexthop_output_result_s53,  // tag, source, hash and length are not checked here
    /* verilator lint_on UNUSEDSIGNAL */
    input slot_t nexthop_fabric_slot_s53,
    input logic [2:0] done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input acl_out_t acl_s42,  // only the deny and error bits are checked here
    /* verilator lint_on UNUSEDSIGNAL */
    input logic route_error_s42,
    input logic group_read_s42,
    input logic member_read_s46,
    input logic next_hop_read_s49,
    input logic [NextHopIdxW-1:0] group_index_s42,
    input logic [31:0] member_slot_s46,  // base plus offset, not truncated
    input logic [NextHopIdxW-1:0] next_hop_index_s49,
    input logic valid_s52,
    input logic key_s52,
    input logic forward_pending_s52,
    input logic next_hop_error_s52
);

  localparam int unsigned Depth = StageResult - StageRouteOut;
  localparam int unsigned MemberAddrDelay = StageEcmpMember - 1 - StageRouteOut;
  localparam int unsigned NextHopAddrDelay = StageNextHop - 1 - StageRouteOut;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // SLOTS
  slot_t slot_line_q[Depth];

  always_ff @(posedge clk) begin
    slot_line_q[0] <= route_slot_s42;
    for (int stage = 1; stage < Depth; stage++) slot_line_q[stage] <= slot_line_q[stage-1];
  end

  a_slot_delay :
  assert property (nexthop_fabric_slot_s53.valid |-> nexthop_fabric_slot_s53 == slot_line_q[Depth-1]);
  a_result_is_key :
  assert property (nexthop_output_valid_s53 ==
      (nexthop_fabric_slot_s53.valid && nexthop_fabric_slot_s53.key));

  // RESULT FIELDS
  a_next_hop_only_forward :
  assert property (nexthop_output_valid_s53 && nexthop_output_result_s53.status != RES_FORWARD
      |-> nexthop_output_result_s53.next_hop == '0 && nexthop_output_result_s53.egress_port == '0
      && nexthop_output_result_s53.rewrite_idx == '0 && !nexthop_output_result_s53.drop
      && !nexthop_output_result_s53.punt);
  a_reserved_zero :
  assert property (nexthop_output_valid_s53 |-> nexthop_output_result_s53.reserved_86 == '0
      && !nexthop_output_result_s53.reserved_23);
  a_lookup_error_fields :
  assert property (nexthop_output_valid_s53
      && nexthop_output_result_s53.status == RES_LOOKUP_ERROR
      |-> nexthop_output_result_s53.source == SRC_NONE
      && nexthop_output_result_s53.match_len == '0 && !nexthop_output_result_s53.acl_hit
      && !nexthop_output_result_s53.acl_count && nexthop_output_result_s53.qos == '0
      && nexthop_output_result_s53.rule_id == '0);
  a_rule_fields_need_hit :
  assert property (nexthop_output_valid_s53 && !nexthop_output_result_s53.acl_hit
      |-> !nexthop_output_result_s53.acl_count && nexthop_output_result_s53.rule_id == '0);
  a_redirect_length :
  assert property (nexthop_output_valid_s53 && nexthop_output_result_s53.source == SRC_REDIRECT
      |-> nexthop_output_result_s53.match_len == '0);

  // MERGE
  // A denied key presents no read to the group, member or next-hop bank
  logic deny_s42;

  assign deny_s42 = route_slot_s42.valid && route_slot_s42.key && acl_s42.apply
      && acl_s42.action.deny && !acl_s42.error && !route_error_s42;

  a_deny_no_group_read :
  assert property (deny_s42 |-> !group_read_s42);
  a_deny_no_member_read :
  assert property (deny_s42 |-> ##MemberAddrDelay !member_read_s46);
  a_deny_no_next_hop_read :
  assert property (deny_s42 |-> ##NextHopAddrDelay !next_hop_read_s49);
  a_deny_status :
  assert property (deny_s42 |-> ##Depth nexthop_output_result_s53.status == RES_DENY);
  a_acl_error_status :
  assert property (route_slot_s42.valid && route_slot_s42.key && acl_s42.error
      |-> ##Depth nexthop_output_result_s53.status == RES_LOOKUP_ERROR);
  a_read_error_is_lookup_error :
  assert property (valid_s52 && key_s52 && forward_pending_s52 && next_hop_error_s52 |=>
      nexthop_output_result_s53.status == RES_LOOKUP_ERROR);

  // TABLE RANGE
  // Every read of the three banks lies inside its bank, and a forwarded next
  // hop has its own next-hop counter.
  a_group_in_range :
  assert property (group_read_s42 |-> 32'(group_index_s42) < EcmpGroupDepth);
  a_member_in_range :
  assert property (member_read_s46 |-> member_slot_s46 < EcmpMemberDepth);
  a_next_hop_in_range :
  assert property (next_hop_read_s49 |-> 32'(next_hop_index_s49) < NextHopDepth);
  a_forward_in_range :
  assert property (nexthop_output_valid_s53 && nexthop_output_result_s53.status == RES_FORWARD
      |-> 32'(nexthop_output_result_s53.next_hop) < NhCounterDepth);

  // MAINTENANCE
  a_one_performer :
  assert property ($onehot0(done_valid));

endmodule

bind uaru_nexthop uaru_nexthop_sva u_nexthop_sva (
    .clk(clk),
    .rst_n(rst_n),
    .route_slot_s42(route_nexthop_out_s42.slot),
    .acl_s42(leaf_nexthop_acl_s42),
    .route_error_s42(route_nexthop_out_s42.route_enable && route_nexthop_out_s42.lookup_error),
    .group_read_s42(group_read_s42),
    .member_read_s46(member_read_s46),
    .next_hop_read_s49(next_hop_read_s49),
    .group_index_s42(merge_s42.next_hop),
    .member_slot_s46(32'(slot_base_s46) + 32'(product_s46 >> HashSliceW)),
    .next_hop_index_s49(member_checked_s49.next_hop),
    .nexthop_output_valid_s53(nexthop_output_valid_s53),
    .nexthop_output_result_s53(nexthop_output_result_s53),
    .nexthop_fabric_slot_s53(nexthop_fabric_slot_s53),
    .done_valid({group_done.valid, member_done.valid, next_hop_done.valid}),
    .valid_s52(valid_q[StageNextHopData]),
    .key_s52(record_s52.key),
    .forward_pending_s52(record_s52.status == RES_FORWARD),
    .next_hop_error_s52(next_hop_error_s52)
);
