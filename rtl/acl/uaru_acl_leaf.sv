// ACL leaf matcher: rule lane banks, slot compares and priority select.
module uaru_acl_leaf
  import uaru_pkg::*;
  import uaru_acl_leaf_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  slot_t         walk_leaf_slot_s30,
    // The table, version and enable of the key were used by the walker
    /* verilator lint_off UNUSEDSIGNAL */
    input  acl_walk_out_t walk_leaf_req_s31,
    /* verilator lint_on UNUSEDSIGNAL */
    input  maint_head_t   fabric_ram_head,
    input  init_bus_t     fabric_ram_init,
    output maint_done_t   leaf_fabric_done,
    output maint_rsp_t    leaf_fabric_rsp,
    output ecc_event_t    leaf_fabric_ecc     [AclLeafEccPorts],
    output acl_out_t      leaf_nexthop_acl_s40
);

  localparam int unsigned RowAddrW = (AclRows > 1) ? $clog2(AclRows) : 1;

  if (StageAclLane != 31 || StageAclOut != 40 || AclLanes != 8 ||
      AclLeafEccPorts != AclLanes) begin : g_stage_check
    $error("uaru_acl_leaf is built for 8 lanes read at stage 31 and a result at stage 40");
  end

  // Walk state carried past the lanes
  typedef struct packed {
    logic        key;
    logic        apply;
    logic        error;
    acl_action_t default_action;
  } leaf_state_t;

  // ---------------------------------------------------------------------------
  // SLOT VALID BITS
  // ---------------------------------------------------------------------------
  logic [StageAclOut-1:StageAclLane+1] valid_q;
  logic [  StageAclOut-2:StageAclLane] valid_in;

  assign valid_in = {valid_q[StageAclOut-2:StageAclLane+1], walk_leaf_req_s31.key.slot.valid};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      for (int stage = StageAclLane + 1; stage < StageAclOut; stage++) begin
        if (valid_in[stage-1] || valid_q[stage]) valid_q[stage] <= valid_in[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 31: LANE READS
  // ---------------------------------------------------------------------------
  logic                             key_read_s31;
  logic        [AclSlotsPerRow-1:0] slot_mask_s31;
  logic        [ HalvesPerLane-1:0] half_enable_s31[AclLanes];
  logic        [      AclLanes-1:0] lane_read_s31;
  leaf_state_t                      state_s31;

  // A key that applies no ACL, or that already met an error, reads no lane
  assign key_read_s31 = walk_leaf_req_s31.key.slot.valid && walk_leaf_req_s31.key.slot.key &&
      walk_leaf_req_s31.apply && !walk_leaf_req_s31.error && walk_leaf_req_s31.leaf;
  assign slot_mask_s31 = walk_leaf_req_s31.slot_mask;

  always_comb begin
    for (int lane = 0; lane < AclLanes; lane++) begin
      if (walk_leaf_req_s31.key.family == FAMILY_IPV6) begin
        half_enable_s31[lane] = {1'b0, key_read_s31 && slot_mask_s31[lane]};
      end else begin
        half_enable_s31[lane] = {2{key_read_s31}} & slot_mask_s31[2*lane+:2];
      end
      lane_read_s31[lane] = |half_enable_s31[lane];
    end
  end

  assign state_s31 = '{
          key: walk_leaf_req_s31.key.slot.key,
          apply: walk_leaf_req_s31.apply,
          error: walk_leaf_req_s31.error,
          default_action: walk_leaf_req_s31.default_action
      };

  // ---------------------------------------------------------------------------
  // LANE BANKS
  // ---------------------------------------------------------------------------
  maint_head_t leaf_ram_head;

  uaru_head_copy u_head_copy (
      .clk             (clk),
      .rst_n           (rst_n),
      .fabric_unit_head(fabric_ram_head),
      .unit_ram_head   (leaf_ram_head)
  );

  logic        [AclLaneWordW-1:0] lane_word_s33  [AclLanes];
  logic        [    AclLanes-1:0] lane_error_s33;
  maint_done_t                    lane_done      [AclLanes];
  maint_rsp_t                     lane_rsp       [AclLanes];

  for (genvar lane = 0; lane < AclLanes; lane++) begin : g_bank
    uaru_ecc_ram #(
        .MemId(acl_lane_mem(lane)),
        .Depth(AclRows),
        .DataW(AclLaneWordW)
    ) u_ram (
        .clk                (clk),
        .rst_n              (rst_n),
        .slot_sm1           (walk_leaf_slot_s30),
        .lookup_ram_rd_en_s0(lane_read_s31[lane]),
        .lookup_ram_addr_s0 (RowAddrW'(walk_leaf_req_s31.row)),
        .ram_lookup_data_s2 (lane_word_s33[lane]),
        .ram_lookup_err_s2  (lane_error_s33[lane]),
        .fabric_ram_head    (leaf_ram_head),
        .ram_fabric_done    (lane_done[lane]),
        .ram_fabric_rsp     (lane_rsp[lane]),
        .fabric_ram_init    (fabric_ram_init),
        .ram_fabric_ecc     (leaf_fabric_ecc[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // KEY AND STATE DELAY
  // ---------------------------------------------------------------------------
  acl_key_t    key_s32;
  acl_key_t    key_s33;
  logic [HalvesPerLane-1:0] half_enable_s32[AclLanes];
  logic [HalvesPerLane-1:0] half_enable_s33[AclLanes];
  leaf_state_t state_q[StageAclLane+1:StageAclOut-1];
  leaf_state_t state_in[StageAclLane:StageAclOut-2];

  always_ff @(posedge clk) begin
    if (valid_in[31]) begin
      key_s32 <= walk_leaf_req_s31.key;
      half_enable_s32 <= half_enable_s31;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[32]) begin
      key_s33 <= key_s32;
      half_enable_s33 <= half_enable_s32;
    end
  end

  // A lane error joins the walk's error when the lane words arrive
  always_comb begin
    for (int stage = StageAclLane; stage < StageAclOut - 1; stage++) begin
      state_in[stage] = (stage == StageAclLane) ? state_s31 : state_q[stage];
    end
    state_in[33].error = state_q[33].error || (|lane_error_s33);
  end

  for (genvar stage = StageAclLane + 1; stage < StageAclOut; stage++) begin : g_state
    always_ff @(posedge clk) begin
      if (valid_in[stage-1]) state_q[stage] <= state_in[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // STAGES 33 AND 34: SLOT COMPARES
  // ---------------------------------------------------------------------------
  acl_candidate_t candidate_s35[LeafCandidates];

  for (genvar lane = 0; lane < AclLanes; lane++) begin : g_lane
    acl_candidate_t lane_candidate_s35[HalvesPerLane];

    uaru_acl_leaf_lane u_lane (
        .clk                      (clk),
        .valid_s33                (valid_q[33]),
        .valid_s34                (valid_q[34]),
        .key_s33                  (key_s33),
        .lane_half_enable_s33     (half_enable_s33[lane]),
        .ram_lane_word_s33        (lane_word_s33[lane]),
        .lane_select_candidate_s35(lane_candidate_s35)
    );

    assign candidate_s35[2*lane]   = lane_candidate_s35[0];
    assign candidate_s35[2*lane+1] = lane_candidate_s35[1];
  end

  // ---------------------------------------------------------------------------
  // STAGES 35 TO 38: PRIORITY SELECT
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  acl_candidate_t winner_s39;  // rank
  /* verilator lint_on UNUSEDSIGNAL */

  uaru_acl_leaf_select u_select (
      .clk                      (clk),
      .valid_s35                (valid_q[35]),
      .valid_s36                (valid_q[36]),
      .valid_s37                (valid_q[37]),
      .valid_s38                (valid_q[38]),
      .lane_select_candidate_s35(candidate_s35),
      .select_leaf_winner_s39   (winner_s39)
  );

  // ---------------------------------------------------------------------------
  // STAGE 39: LEAF RESULT
  // ---------------------------------------------------------------------------
  acl_out_t    out_s39;
  leaf_state_t state_s39;

  assign state_s39 = state_q[39];

  // A lane with an uncorrectable word may report a false match, so an error
  // clears the hit.
  always_comb begin
    out_s39 = '0;
    if (state_s39.key) begin
      out_s39.apply = state_s39.apply;
      out_s39.error = state_s39.error;
      out_s39.hit   = state_s39.apply && !state_s39.error && winner_s39.match;
      if (out_s39.hit) begin
        out_s39.action  = winner_s39.action;
        out_s39.rule_id = winner_s39.rule_id;
      end else if (state_s39.apply) begin
        out_s39.action = state_s39.default_action;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) leaf_nexthop_acl_s40 <= '0;
    else if (valid_q[39]) leaf_nexthop_acl_s40 <= out_s39;
  end

  // ---------------------------------------------------------------------------
  // MAINTENANCE
  // ---------------------------------------------------------------------------
  // At most one lane performs the head in a cycle, so an OR merges them.
  always_comb begin
    leaf_fabric_done = '0;
    leaf_fabric_rsp  = '0;
    for (int lane = 0; lane < AclLanes; lane++) begin
      leaf_fabric_done = leaf_fabric_done | lane_done[lane];
      leaf_fabric_rsp  = leaf_fabric_rsp | lane_rsp[lane];
    end
  end

endmodule
