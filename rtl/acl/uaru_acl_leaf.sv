// ACL leaf matcher: rule lane banks, slot compares and priority select.
module uaru_acl_leaf
  import uaru_pkg::*;
  import uaru_acl_leaf_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    // The table, version and enable of the key were used by the walker
    /* verilator lint_off UNUSEDSIGNAL */
    input  acl_walk_out_t walk_leaf_req_s32,                      // sm1 of the lane banks
    /* verilator lint_on UNUSEDSIGNAL */
    input  maint_head_t   fabric_ram_head,
    input  init_bus_t     fabric_ram_init,
    output maint_done_t   leaf_fabric_done,
    output maint_rsp_t    leaf_fabric_rsp,
    output ecc_event_t    leaf_fabric_ecc     [AclLeafEccPorts],
    output acl_out_t      leaf_nexthop_acl_s42
);

  localparam int unsigned RowAddrW = (AclRows > 1) ? $clog2(AclRows) : 1;

  // The lane banks are read one stage after the walker's record arrives, so
  // the address goes to their pin registers straight from the record.
  localparam int unsigned StageLaneRead = StageAclLane + 1;  // 33
  localparam int unsigned StageLaneWord = StageLaneRead + MemReadCycles;  // 35, corrected words
  localparam int unsigned StageLeafResult = StageAclOut - 1;  // 41

  if (StageLaneWord + 7 != StageAclOut || AclLanes != 8 ||
      AclLeafEccPorts != AclLanes) begin : g_stage_check
    $error("uaru_acl_leaf is built for 8 lanes and seven stages from the lane words to the result");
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

  assign valid_in = {valid_q[StageAclOut-2:StageAclLane+1], walk_leaf_req_s32.key.slot.valid};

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
  // STAGE 32: LANE READ ENABLES AND ROW
  // ---------------------------------------------------------------------------
  logic                             key_read_s32;
  logic        [AclSlotsPerRow-1:0] slot_mask_s32;
  logic        [ HalvesPerLane-1:0] half_enable_s32[AclLanes];
  logic        [      AclLanes-1:0] lane_read_s32;
  logic        [      RowAddrW-1:0] row_s32;
  leaf_state_t                      state_s32;

  // A key that applies no ACL, or that already met an error, reads no lane
  assign key_read_s32 = walk_leaf_req_s32.key.slot.valid && walk_leaf_req_s32.key.slot.key &&
      walk_leaf_req_s32.apply && !walk_leaf_req_s32.error && walk_leaf_req_s32.leaf;
  assign slot_mask_s32 = walk_leaf_req_s32.slot_mask;
  assign row_s32 = RowAddrW'(walk_leaf_req_s32.row);

  always_comb begin
    for (int lane = 0; lane < AclLanes; lane++) begin
      if (walk_leaf_req_s32.key.family == FAMILY_IPV6) begin
        half_enable_s32[lane] = {1'b0, key_read_s32 && slot_mask_s32[lane]};
      end else begin
        half_enable_s32[lane] = {2{key_read_s32}} & slot_mask_s32[2*lane+:2];
      end
      lane_read_s32[lane] = |half_enable_s32[lane];
    end
  end

  assign state_s32 = '{
          key: walk_leaf_req_s32.key.slot.key,
          apply: walk_leaf_req_s32.apply,
          error: walk_leaf_req_s32.error,
          default_action: walk_leaf_req_s32.default_action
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

  logic        [AclLaneWordW-1:0] lane_word_s35  [AclLanes];
  logic        [    AclLanes-1:0] lane_error_s35;
  maint_done_t                    lane_done      [AclLanes];
  maint_rsp_t                     lane_rsp       [AclLanes];

  for (genvar lane = 0; lane < AclLanes; lane++) begin : g_bank
    uaru_ecc_ram #(
        .MemId(acl_lane_mem(lane)),
        .Depth(AclRows),
        .DataW(AclLaneWordW)
    ) u_ram (
        .clk                 (clk),
        .rst_n               (rst_n),
        .slot_sm1            (walk_leaf_req_s32.key.slot),
        .lookup_ram_rd_en_sm1(lane_read_s32[lane]),
        .lookup_ram_addr_sm1 (row_s32),
        .ram_lookup_data_s2  (lane_word_s35[lane]),
        .ram_lookup_err_s2   (lane_error_s35[lane]),
        .fabric_ram_head     (leaf_ram_head),
        .ram_fabric_done     (lane_done[lane]),
        .ram_fabric_rsp      (lane_rsp[lane]),
        .fabric_ram_init     (fabric_ram_init),
        .ram_fabric_ecc      (leaf_fabric_ecc[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // KEY AND STATE DELAY
  // ---------------------------------------------------------------------------
  acl_key_t                        key_q        [StageAclLane+1:StageLaneWord];
  logic        [HalvesPerLane-1:0] half_enable_q[StageAclLane+1:StageLaneWord] [AclLanes];
  leaf_state_t                     state_q      [StageAclLane+1:StageAclOut-1];
  leaf_state_t                     state_in     [  StageAclLane:StageAclOut-2];

  for (genvar stage = StageAclLane + 1; stage <= StageLaneWord; stage++) begin : g_key
    if (stage == StageAclLane + 1) begin : g_first
      always_ff @(posedge clk) begin
        if (valid_in[stage-1]) begin
          key_q[stage] <= walk_leaf_req_s32.key;
          half_enable_q[stage] <= half_enable_s32;
        end
      end
    end else begin : g_later
      always_ff @(posedge clk) begin
        if (valid_in[stage-1]) begin
          key_q[stage] <= key_q[stage-1];
          half_enable_q[stage] <= half_enable_q[stage-1];
        end
      end
    end
  end

  // A lane error joins the walk's error when the lane words arrive
  always_comb begin
    for (int stage = StageAclLane; stage < StageAclOut - 1; stage++) begin
      state_in[stage] = (stage == StageAclLane) ? state_s32 : state_q[stage];
    end
    state_in[StageLaneWord].error = state_q[StageLaneWord].error || (|lane_error_s35);
  end

  for (genvar stage = StageAclLane + 1; stage < StageAclOut; stage++) begin : g_state
    always_ff @(posedge clk) begin
      if (valid_in[stage-1]) state_q[stage] <= state_in[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // STAGES 35 AND 36: SLOT COMPARES
  // ---------------------------------------------------------------------------
  acl_candidate_t candidate_s37[LeafCandidates];

  for (genvar lane = 0; lane < AclLanes; lane++) begin : g_lane
    acl_candidate_t lane_candidate_s37[HalvesPerLane];

    uaru_acl_leaf_lane u_lane (
        .clk                      (clk),
        .valid_s35                (valid_q[StageLaneWord]),
        .valid_s36                (valid_q[StageLaneWord+1]),
        .key_s35                  (key_q[StageLaneWord]),
        .lane_half_enable_s35     (half_enable_q[StageLaneWord][lane]),
        .ram_lane_word_s35        (lane_word_s35[lane]),
        .lane_select_candidate_s37(lane_candidate_s37)
    );

    assign candidate_s37[2*lane]   = lane_candidate_s37[0];
    assign candidate_s37[2*lane+1] = lane_candidate_s37[1];
  end

  // ---------------------------------------------------------------------------
  // STAGES 37 TO 40: PRIORITY SELECT
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  acl_candidate_t winner_s41;  // rank
  /* verilator lint_on UNUSEDSIGNAL */

  uaru_acl_leaf_select u_select (
      .clk                      (clk),
      .valid_s37                (valid_q[StageLaneWord+2]),
      .valid_s38                (valid_q[StageLaneWord+3]),
      .valid_s39                (valid_q[StageLaneWord+4]),
      .valid_s40                (valid_q[StageLaneWord+5]),
      .lane_select_candidate_s37(candidate_s37),
      .select_leaf_winner_s41   (winner_s41)
  );

  // ---------------------------------------------------------------------------
  // STAGE 41: LEAF RESULT
  // ---------------------------------------------------------------------------
  acl_out_t    out_s41;
  leaf_state_t state_s41;

  assign state_s41 = state_q[StageLeafResult];

  // A lane with an uncorrectable word may report a false match, so an error
  // clears the hit. A counted winner whose rule id has no counter word is an
  // error too, so that no counter is aliased.
  logic counter_beyond_s41;

  assign counter_beyond_s41 = winner_s41.match && winner_s41.action.count && !rule_counter_in_range(
      winner_s41.rule_id
  );

  always_comb begin
    out_s41 = '0;
    if (state_s41.key) begin
      out_s41.apply = state_s41.apply;
      out_s41.error = state_s41.error || (state_s41.apply && counter_beyond_s41);
      out_s41.hit   = state_s41.apply && !out_s41.error && winner_s41.match;
      if (out_s41.hit) begin
        out_s41.action  = winner_s41.action;
        out_s41.rule_id = winner_s41.rule_id;
      end else if (state_s41.apply) begin
        out_s41.action = state_s41.default_action;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) leaf_nexthop_acl_s42 <= '0;
    else if (valid_q[StageLeafResult]) leaf_nexthop_acl_s42 <= out_s41;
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
