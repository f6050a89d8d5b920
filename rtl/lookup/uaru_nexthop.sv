// Route merge, ECMP member select, next-hop read and result format.
module uaru_nexthop
  import uaru_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    // The family is not needed past the route lookup
    /* verilator lint_off UNUSEDSIGNAL */
    input  route_out_t                route_nexthop_out_s42,
    /* verilator lint_on UNUSEDSIGNAL */
    input  acl_out_t                  leaf_nexthop_acl_s42,
    input  maint_head_t               fabric_ram_head,
    input  init_bus_t                 fabric_ram_init,
    output maint_done_t               nexthop_fabric_done,
    output maint_rsp_t                nexthop_fabric_rsp,
    output ecc_event_t                nexthop_fabric_ecc       [3],
    output logic                      nexthop_output_valid_s53,
    output result_t                   nexthop_output_result_s53,
    output logic        [PktLenW-1:0] nexthop_stats_pkt_len_s53,
    output slot_t                     nexthop_fabric_slot_s53
);

  localparam int unsigned GroupAddrW = $clog2(EcmpGroupDepth);
  localparam int unsigned MemberAddrW = $clog2(EcmpMemberDepth);
  localparam int unsigned NextHopAddrW = $clog2(NextHopDepth);
  localparam int unsigned HashSliceW = 16;
  localparam int unsigned ProductW = HashSliceW + EcmpSlotCountW;

  // Stages named in the signal suffixes below
  localparam int unsigned StageMerge = StageRouteOut;  // 42, group address to the pin registers
  localparam int unsigned StageGroupData = StageEcmpGroup + MemReadCycles;  // 45, multiply
  localparam int unsigned StageMemberAddr = StageEcmpMember - 1;  // 46, add
  localparam int unsigned StageMemberData = StageEcmpMember + MemReadCycles;  // 49
  localparam int unsigned StageNextHopData = StageNextHop + MemReadCycles;  // 52, format

  if (StageMerge != 42 || StageEcmpGroup != 43 || StageGroupData != 45 ||
      StageMemberAddr != 46 || StageMemberData != 49 || StageNextHop != 50 ||
      StageNextHopData != 52 || StageResult != 53) begin : g_stage_check
    $error("uaru_nexthop is built for stages 42, 43, 45, 46, 49, 50, 52 and 53");
  end

  // Carried from the merge to the result. Status RES_FORWARD with ecmp set
  // still needs the group and the member.
  typedef struct packed {
    logic                   key;
    logic [BubbleSeqW-1:0]  seq;
    logic [KeyNumW-1:0]     key_num;
    logic [TagW-1:0]        tag;
    logic [HashW-1:0]       flow_hash;
    logic [PktLenW-1:0]     pkt_len;
    logic [QosW-1:0]        qos;
    logic                   acl_hit;
    logic                   acl_count;
    logic [RuleIdW-1:0]     rule_id;
    route_source_e          source;
    logic [PrefixLenW-1:0]  match_len;
    result_status_e         status;
    logic                   ecmp;
    logic [NextHopIdxW-1:0] next_hop;
  } record_t;

  record_t record_s43;
  record_t record_s44;
  record_t record_s45;
  record_t record_s46;
  record_t record_s47;
  record_t record_s48;
  record_t record_s49;
  record_t record_s50;
  record_t record_s51;
  /* verilator lint_off UNUSEDSIGNAL */
  record_t record_s52;  // ecmp is spent by stage 49
  /* verilator lint_on UNUSEDSIGNAL */

  maint_done_t group_done;
  maint_done_t member_done;
  maint_done_t next_hop_done;
  maint_rsp_t group_rsp;
  maint_rsp_t member_rsp;
  maint_rsp_t next_hop_rsp;

  // ---------------------------------------------------------------------------
  // SLOT VALID BITS
  // ---------------------------------------------------------------------------
  logic [StageResult:StageMerge+1] valid_q;
  logic [StageResult-1:StageMerge] valid_in;

  assign valid_in = {valid_q[StageResult-1:StageMerge+1], route_nexthop_out_s42.slot.valid};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      for (int stage = StageMerge + 1; stage <= StageResult; stage++) begin
        if (valid_in[stage-1] || valid_q[stage]) valid_q[stage] <= valid_in[stage-1];
      end
    end
  end

  // Each memory takes the slot one stage before its access stage
  slot_t slot_s46;
  slot_t slot_s49;
  slot_t slot_s53;

  assign slot_s46 = '{
          valid: valid_q[StageMemberAddr],
          key: record_s46.key,
          seq: record_s46.seq,
          key_num: record_s46.key_num
      };
  assign slot_s49 = '{
          valid: valid_q[StageMemberData],
          key: record_s49.key,
          seq: record_s49.seq,
          key_num: record_s49.key_num
      };

  // ---------------------------------------------------------------------------
  // HEAD COPY
  // ---------------------------------------------------------------------------
  maint_head_t nexthop_ram_head;

  uaru_head_copy u_head_copy (
      .clk             (clk),
      .rst_n           (rst_n),
      .fabric_unit_head(fabric_ram_head),
      .unit_ram_head   (nexthop_ram_head)
  );
  always_comb begin
    nexthop_fabric_slot_s53 = slot_s53;
    nexthop_fabric_slot_s53.valid = valid_q[StageResult];
  end

  // ---------------------------------------------------------------------------
  // STAGE 42: MERGE AND GROUP ADDRESS
  // ---------------------------------------------------------------------------
  // Errors from either path come first, then deny, then redirect, then the
  // route. A route error counts only when the route lookup ran.
  record_t merge_s42;
  /* verilator lint_off UNUSEDSIGNAL */
  route_out_t route_s42;  // family
  /* verilator lint_on UNUSEDSIGNAL */
  acl_out_t acl_s42;
  route_res_t target_s42;
  logic acl_deny_s42;
  logic acl_redirect_s42;
  logic acl_rule_s42;
  logic group_read_s42;

  assign route_s42 = route_nexthop_out_s42;
  assign acl_s42 = leaf_nexthop_acl_s42;
  assign acl_deny_s42 = acl_s42.apply && acl_s42.action.deny;
  assign acl_redirect_s42 = acl_s42.apply && acl_s42.action.redirect;
  assign acl_rule_s42 = acl_s42.apply && acl_s42.hit;

  always_comb begin
    target_s42 = route_s42.result;
    if (acl_redirect_s42) target_s42 = acl_s42.action.target;

    merge_s42.key = route_s42.slot.key;
    merge_s42.seq = route_s42.slot.seq;
    merge_s42.key_num = route_s42.slot.key_num;
    merge_s42.tag = route_s42.tag;
    merge_s42.flow_hash = route_s42.flow_hash;
    merge_s42.pkt_len = route_s42.pkt_len;
    merge_s42.qos = acl_s42.apply ? acl_s42.action.qos : '0;
    merge_s42.acl_hit = acl_rule_s42;
    merge_s42.acl_count = acl_rule_s42 && acl_s42.action.count;
    merge_s42.rule_id = acl_rule_s42 ? acl_s42.rule_id : '0;
    merge_s42.source = acl_redirect_s42 ? SRC_REDIRECT : route_s42.source;
    merge_s42.match_len = acl_redirect_s42 ? '0 : route_s42.match_len;
    merge_s42.status = RES_FORWARD;
    merge_s42.ecmp = target_s42.kind == RES_KIND_ECMP;
    merge_s42.next_hop = target_s42.index;

    if (acl_s42.error || (route_s42.route_enable && route_s42.lookup_error)) begin
      merge_s42.status = RES_LOOKUP_ERROR;
    end else if (acl_deny_s42) begin
      merge_s42.status = RES_DENY;
    end else if (!acl_redirect_s42 && !route_s42.route_enable) begin
      merge_s42.status = RES_BYPASS;
    end else if (!acl_redirect_s42 && !route_s42.hit) begin
      merge_s42.status = RES_NO_ROUTE;
    end else if (!route_res_valid(target_s42)) begin
      // A kind or an index that no command writes is treated like a failed read
      merge_s42.status = RES_LOOKUP_ERROR;
    end

    if (merge_s42.status != RES_FORWARD) begin
      merge_s42.ecmp = 1'b0;
      merge_s42.next_hop = '0;
      merge_s42.source = SRC_NONE;
      merge_s42.match_len = '0;
    end
  end

  // The merged group index goes straight to the pin registers of the group
  // bank, so the merge and the wrapper's row decode share this cycle.
  assign group_read_s42 = route_s42.slot.valid && merge_s42.key &&
      (merge_s42.status == RES_FORWARD) && merge_s42.ecmp;

  always_ff @(posedge clk) begin
    if (valid_in[StageMerge]) record_s43 <= merge_s42;
  end

  // ---------------------------------------------------------------------------
  // STAGES 43 TO 45: GROUP READ
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  ecmp_group_t group_s45;  // reserved bits
  /* verilator lint_on UNUSEDSIGNAL */
  logic group_error_s45;

  uaru_ecc_ram #(
      .MemId(MEM_ECMP_GROUP),
      .Depth(EcmpGroupDepth),
      .DataW(EcmpGroupW)
  ) u_group_ram (
      .clk                 (clk),
      .rst_n               (rst_n),
      .slot_sm1            (route_s42.slot),
      .lookup_ram_rd_en_sm1(group_read_s42),
      .lookup_ram_addr_sm1 (merge_s42.next_hop[GroupAddrW-1:0]),
      .ram_lookup_data_s2  (group_s45),
      .ram_lookup_err_s2   (group_error_s45),
      .fabric_ram_head     (nexthop_ram_head),
      .ram_fabric_done     (group_done),
      .ram_fabric_rsp      (group_rsp),
      .fabric_ram_init     (fabric_ram_init),
      .ram_fabric_ecc      (nexthop_fabric_ecc[0])
  );

  always_ff @(posedge clk) begin
    if (valid_q[StageEcmpGroup]) record_s44 <= record_s43;
  end

  always_ff @(posedge clk) begin
    if (valid_q[StageEcmpGroup+1]) record_s45 <= record_s44;
  end

  // ---------------------------------------------------------------------------
  // STAGE 45: SLOT MULTIPLY
  // ---------------------------------------------------------------------------
  record_t group_checked_s45;
  logic [ProductW-1:0] product_s45;
  logic [ProductW-1:0] product_s46;
  logic [NextHopIdxW-1:0] slot_base_s46;

  assign product_s45 = ProductW'(record_s45.flow_hash[HashSliceW-1:0]) *
      ProductW'(group_s45.slot_count);

  always_comb begin
    group_checked_s45 = record_s45;
    if (record_s45.status == RES_FORWARD && record_s45.ecmp) begin
      if (group_error_s45) begin
        group_checked_s45.status = RES_LOOKUP_ERROR;
        group_checked_s45.source = SRC_NONE;
        group_checked_s45.match_len = '0;
      end else if (group_s45.slot_count == '0) begin
        group_checked_s45.status = RES_NO_ROUTE;
      end else if (!ecmp_slots_in_range(group_s45.slot_base, group_s45.slot_count)) begin
        group_checked_s45.status = RES_LOOKUP_ERROR;
        group_checked_s45.source = SRC_NONE;
        group_checked_s45.match_len = '0;
      end
    end
    if (group_checked_s45.status != RES_FORWARD) begin
      group_checked_s45.ecmp = 1'b0;
      group_checked_s45.next_hop = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[StageGroupData]) begin
      record_s46 <= group_checked_s45;
      product_s46 <= product_s45;
      slot_base_s46 <= group_s45.slot_base;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 46: SLOT ADD AND MEMBER ADDRESS
  // ---------------------------------------------------------------------------
  record_t member_slot_s46;
  logic member_read_s46;

  always_comb begin
    member_slot_s46 = record_s46;
    if (record_s46.ecmp) begin
      member_slot_s46.next_hop = slot_base_s46 + NextHopIdxW'(product_s46 >> HashSliceW);
    end
  end

  assign member_read_s46 = valid_q[StageMemberAddr] && record_s46.key && record_s46.ecmp;

  always_ff @(posedge clk) begin
    if (valid_q[StageMemberAddr]) record_s47 <= member_slot_s46;
  end

  // ---------------------------------------------------------------------------
  // STAGES 47 TO 49: MEMBER READ
  // ---------------------------------------------------------------------------
  logic [EcmpMemberW-1:0] member_s49;
  logic member_error_s49;

  uaru_ecc_ram #(
      .MemId(MEM_ECMP_MEMBER),
      .Depth(EcmpMemberDepth),
      .DataW(EcmpMemberW)
  ) u_member_ram (
      .clk                 (clk),
      .rst_n               (rst_n),
      .slot_sm1            (slot_s46),
      .lookup_ram_rd_en_sm1(member_read_s46),
      .lookup_ram_addr_sm1 (member_slot_s46.next_hop[MemberAddrW-1:0]),
      .ram_lookup_data_s2  (member_s49),
      .ram_lookup_err_s2   (member_error_s49),
      .fabric_ram_head     (nexthop_ram_head),
      .ram_fabric_done     (member_done),
      .ram_fabric_rsp      (member_rsp),
      .fabric_ram_init     (fabric_ram_init),
      .ram_fabric_ecc      (nexthop_fabric_ecc[1])
  );

  always_ff @(posedge clk) begin
    if (valid_q[StageEcmpMember]) record_s48 <= record_s47;
  end

  always_ff @(posedge clk) begin
    if (valid_q[StageEcmpMember+1]) record_s49 <= record_s48;
  end

  // ---------------------------------------------------------------------------
  // STAGE 49: MEMBER CHECK AND NEXT-HOP ADDRESS
  // ---------------------------------------------------------------------------
  record_t member_checked_s49;
  logic next_hop_read_s49;

  always_comb begin
    member_checked_s49 = record_s49;
    if (record_s49.ecmp) begin
      if (member_error_s49 || !next_hop_in_range(member_s49)) begin
        member_checked_s49.status = RES_LOOKUP_ERROR;
        member_checked_s49.source = SRC_NONE;
        member_checked_s49.match_len = '0;
        member_checked_s49.next_hop = '0;
      end else begin
        member_checked_s49.next_hop = member_s49;
      end
    end
  end

  assign next_hop_read_s49 = valid_q[StageMemberData] && record_s49.key &&
      (member_checked_s49.status == RES_FORWARD);

  always_ff @(posedge clk) begin
    if (valid_q[StageMemberData]) record_s50 <= member_checked_s49;
  end

  // ---------------------------------------------------------------------------
  // STAGES 50 TO 52: NEXT-HOP READ
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  next_hop_t next_hop_s52;  // reserved bits
  /* verilator lint_on UNUSEDSIGNAL */
  logic next_hop_error_s52;

  uaru_ecc_ram #(
      .MemId(MEM_NEXT_HOP),
      .Depth(NextHopDepth),
      .DataW(NextHopW)
  ) u_next_hop_ram (
      .clk                 (clk),
      .rst_n               (rst_n),
      .slot_sm1            (slot_s49),
      .lookup_ram_rd_en_sm1(next_hop_read_s49),
      .lookup_ram_addr_sm1 (member_checked_s49.next_hop[NextHopAddrW-1:0]),
      .ram_lookup_data_s2  (next_hop_s52),
      .ram_lookup_err_s2   (next_hop_error_s52),
      .fabric_ram_head     (nexthop_ram_head),
      .ram_fabric_done     (next_hop_done),
      .ram_fabric_rsp      (next_hop_rsp),
      .fabric_ram_init     (fabric_ram_init),
      .ram_fabric_ecc      (nexthop_fabric_ecc[2])
  );

  always_ff @(posedge clk) begin
    if (valid_q[StageNextHop]) record_s51 <= record_s50;
  end

  always_ff @(posedge clk) begin
    if (valid_q[StageNextHop+1]) record_s52 <= record_s51;
  end

  // ---------------------------------------------------------------------------
  // STAGE 52: RESULT FORMAT
  // ---------------------------------------------------------------------------
  result_t result_s52;
  logic forward_s52;

  assign forward_s52 = (record_s52.status == RES_FORWARD) && !next_hop_error_s52;

  always_comb begin
    result_s52 = '0;
    result_s52.tag = record_s52.tag;
    result_s52.flow_hash = record_s52.flow_hash;
    result_s52.status = record_s52.status;
    result_s52.source = record_s52.source;
    result_s52.match_len = record_s52.match_len;
    result_s52.qos = record_s52.qos;
    result_s52.acl_hit = record_s52.acl_hit;
    result_s52.acl_count = record_s52.acl_count;
    result_s52.rule_id = record_s52.rule_id;
    if (forward_s52) begin
      result_s52.next_hop = record_s52.next_hop;
      result_s52.egress_port = next_hop_s52.egress_port;
      result_s52.rewrite_idx = next_hop_s52.rewrite_idx;
      result_s52.drop = next_hop_s52.drop;
      result_s52.punt = next_hop_s52.punt;
    end else if (record_s52.status == RES_FORWARD) begin
      result_s52.status = RES_LOOKUP_ERROR;
    end

    // A lookup error keeps only the tag and the hash
    if (result_s52.status == RES_LOOKUP_ERROR) begin
      result_s52 = '0;
      result_s52.tag = record_s52.tag;
      result_s52.flow_hash = record_s52.flow_hash;
      result_s52.status = RES_LOOKUP_ERROR;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) nexthop_output_valid_s53 <= 1'b0;
    else if (valid_q[StageNextHopData] || nexthop_output_valid_s53) begin
      nexthop_output_valid_s53 <= valid_q[StageNextHopData] && record_s52.key;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[StageNextHopData]) begin
      nexthop_output_result_s53 <= result_s52;
      nexthop_stats_pkt_len_s53 <= record_s52.pkt_len;
      slot_s53 <= '{
          valid: 1'b1,
          key: record_s52.key,
          seq: record_s52.seq,
          key_num: record_s52.key_num
      };
    end
  end

  // ---------------------------------------------------------------------------
  // MAINTENANCE
  // ---------------------------------------------------------------------------
  // At most one of the three memories performs the head in a cycle
  assign nexthop_fabric_done = maint_done_t'(group_done | member_done | next_hop_done);
  assign nexthop_fabric_rsp  = maint_rsp_t'(group_rsp | member_rsp | next_hop_rsp);

endmodule
