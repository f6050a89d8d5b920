// Assertions on the ACL leaf matcher.
// Reset is sampled by the clocked disable conditions as well as by the design's flops
/* verilator lint_off SYNCASYNCNET */
module uaru_acl_leaf_sva
  import uaru_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    // Only the slot, family, apply, error, leaf and mask are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input acl_walk_out_t                  walk_leaf_req_s32,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [  AclLanes-1:0] lane_read_s32,
    input logic          [  AclLanes-1:0] lane_done_valid,
    input logic                           valid_s37,
    input logic          [2*AclLanes-1:0] half_enable_s35,      // bit 2 * lane + half
    input logic          [2*AclLanes-1:0] candidate_match_s37,  // same order
    input logic                           valid_s41,
    input acl_out_t                       leaf_nexthop_acl_s42
);

  localparam int unsigned Depth = StageAclOut - 1 - StageAclLane;
  localparam int unsigned OutDelay = StageAclOut - StageAclLane;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [AclLanes-1:0] lane_in_mask;
  logic                key_read;

  always_comb begin
    for (int lane = 0; lane < AclLanes; lane++) begin
      lane_in_mask[lane] = (walk_leaf_req_s32.key.family == FAMILY_IPV6) ?
          walk_leaf_req_s32.slot_mask[lane] : |walk_leaf_req_s32.slot_mask[2*lane+:2];
    end
  end

  assign key_read = walk_leaf_req_s32.key.slot.valid && walk_leaf_req_s32.key.slot.key &&
      walk_leaf_req_s32.apply && !walk_leaf_req_s32.error && walk_leaf_req_s32.leaf;

  // LANE READS
  a_read_only_leaf_keys :
  assert property (|lane_read_s32 |-> key_read);
  a_read_exactly_masked_lanes :
  assert property (key_read |-> lane_read_s32 == lane_in_mask);
  a_one_performer :
  assert property ($onehot0(lane_done_valid));

  // SLOTS
  // The delay check waits until every stage has been filled since reset
  logic [3:0] warm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) warm <= '0;
    else if (warm != 4'(Depth)) warm <= warm + 4'd1;
  end

  a_slot_delay :
  assert property (warm == 4'(Depth) |-> valid_s41 == $past(
      walk_leaf_req_s32.key.slot.valid, Depth
  ));

  // CANDIDATES
  // Lane words that no key of this slot read are stale or never written, so
  // only an enabled half may match
  a_match_needs_enabled_half :
  assert property (valid_s37 |-> (candidate_match_s37 & ~$past(half_enable_s35, 2)) == '0);

  // RESULT
  a_hit_needs_apply :
  assert property (leaf_nexthop_acl_s42.hit |-> leaf_nexthop_acl_s42.apply
      && !leaf_nexthop_acl_s42.error);
  a_rule_id_needs_hit :
  assert property (!leaf_nexthop_acl_s42.hit |-> leaf_nexthop_acl_s42.rule_id == '0);
  a_no_action_without_apply :
  assert property (!leaf_nexthop_acl_s42.apply |-> leaf_nexthop_acl_s42.action == '0);
  a_counted_rule_in_range :
  assert property (leaf_nexthop_acl_s42.hit && leaf_nexthop_acl_s42.action.count
      |-> 32'(leaf_nexthop_acl_s42.rule_id) < RuleCounterDepth);
  a_walk_error_kept :
  assert property (walk_leaf_req_s32.key.slot.valid && walk_leaf_req_s32.key.slot.key
      && walk_leaf_req_s32.error |-> ##OutDelay leaf_nexthop_acl_s42.error);

endmodule

bind uaru_acl_leaf uaru_acl_leaf_sva u_acl_leaf_sva (
    .clk(clk),
    .rst_n(rst_n),
    .walk_leaf_req_s32(walk_leaf_req_s32),
    .lane_read_s32(lane_read_s32),
    .lane_done_valid({
      lane_done[7].valid,
      lane_done[6].valid,
      lane_done[5].valid,
      lane_done[4].valid,
      lane_done[3].valid,
      lane_done[2].valid,
      lane_done[1].valid,
      lane_done[0].valid
    }),
    .valid_s37(valid_q[StageLaneWord+2]),
    .half_enable_s35({
      half_enable_q[StageLaneWord][7],
      half_enable_q[StageLaneWord][6],
      half_enable_q[StageLaneWord][5],
      half_enable_q[StageLaneWord][4],
      half_enable_q[StageLaneWord][3],
      half_enable_q[StageLaneWord][2],
      half_enable_q[StageLaneWord][1],
      half_enable_q[StageLaneWord][0]
    }),
    .candidate_match_s37({
      candidate_s37[15].match,
      candidate_s37[14].match,
      candidate_s37[13].match,
      candidate_s37[12].match,
      candidate_s37[11].match,
      candidate_s37[10].match,
      candidate_s37[9].match,
      candidate_s37[8].match,
      candidate_s37[7].match,
      candidate_s37[6].match,
      candidate_s37[5].match,
      candidate_s37[4].match,
      candidate_s37[3].match,
      candidate_s37[2].match,
      candidate_s37[1].match,
      candidate_s37[0].match
    }),
    .valid_s41(valid_q[StageAclOut-1]),
    .leaf_nexthop_acl_s42(leaf_nexthop_acl_s42)
);
