// Route merge, ECMP member select, next-hop read and result format.
module uaru_nexthop
  import uaru_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    // The family is not needed past the route lookup
    /* verilator lint_off UNUSEDSIGNAL */
    input  route_out_t                route_nexthop_out_s40,
    /* verilator lint_on UNUSEDSIGNAL */
    input  acl_out_t                  leaf_nexthop_acl_s40,
    input  maint_head_t               fabric_ram_head,
    input  init_bus_t                 fabric_ram_init,
    output maint_done_t               nexthop_fabric_done,
    output maint_rsp_t                nexthop_fabric_rsp,
    output ecc_event_t                nexthop_fabric_ecc       [3],
    output logic                      nexthop_output_valid_s50,
    output result_t                   nexthop_output_result_s50,
    output logic        [PktLenW-1:0] nexthop_stats_pkt_len_s50,
    output slot_t                     nexthop_fabric_slot_s50
);

  localparam int unsigned GroupAddrW = $clog2(EcmpGroupDepth);
  localparam int unsigned MemberAddrW = $clog2(EcmpMemberDepth);
  localparam int unsigned NextHopAddrW = $clog2(NextHopDepth);
  localparam int unsigned HashSliceW = 16;
  localparam int unsigned ProductW = HashSliceW + EcmpSlotCountW;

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

  record_t record_s41;
  record_t record_s42;
  record_t record_s43;
  record_t record_s44;
  record_t record_s45;
  record_t record_s46;
  record_t record_s47;
  record_t record_s48;
  /* verilator lint_off UNUSEDSIGNAL */
  record_t record_s49;  // ecmp is spent by stage 47
  /* verilator lint_on UNUSEDSIGNAL */

  maint_done_t group_done;
  maint_done_t member_done;
  maint_done_t next_hop_done;
  maint_rsp_t group_rsp;
  maint_rsp_t member_rsp;
  maint_rsp_t next_hop_rsp;

  // Stage numbers below are those of the package
  if (StageRouteOut != 40 || StageEcmpGroup != 41 || StageEcmpMember != 45 ||
      StageNextHop != 47 || StageResult != 50) begin : g_stage_check
    $error("uaru_nexthop is built for stages 40, 41, 45, 47 and 50");
  end

  // ---------------------------------------------------------------------------
  // SLOT VALID BITS
  // ---------------------------------------------------------------------------
  logic [StageResult:StageRouteOut+1] valid_q;
  logic [StageResult-1:StageRouteOut] valid_in;

  assign valid_in = {valid_q[StageResult-1:StageRouteOut+1], route_nexthop_out_s40.slot.valid};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      for (int stage = StageRouteOut + 1; stage <= StageResult; stage++) begin
        if (valid_in[stage-1] || valid_q[stage]) valid_q[stage] <= valid_in[stage-1];
      end
    end
  end

  // Each memory takes the slot one stage before its access stage
  slot_t slot_s44;
  slot_t slot_s46;
  slot_t slot_s50;

  assign slot_s44 = '{
          valid: valid_q[44],
          key: record_s44.key,
          seq: record_s44.seq,
          key_num: record_s44.key_num
      };
  assign slot_s46 = '{
          valid: valid_q[46],
          key: record_s46.key,
          seq: record_s46.seq,
          key_num: record_s46.key_num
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
    nexthop_fabric_slot_s50 = slot_s50;
    nexthop_fabric_slot_s50.valid = valid_q[50];
  end

  // ---------------------------------------------------------------------------
  // STAGE 40: MERGE
  // ---------------------------------------------------------------------------
  // Errors from either path come first, then deny, then redirect, then the
  // route. A route error counts only when the route lookup ran.
  record_t merge_s40;
  /* verilator lint_off UNUSEDSIGNAL */
  route_out_t route_s40;  // family
  /* verilator lint_on UNUSEDSIGNAL */
  acl_out_t acl_s40;
  route_res_t target_s40;
  logic acl_deny_s40;
  logic acl_redirect_s40;
  logic acl_rule_s40;

  assign route_s40 = route_nexthop_out_s40;
  assign acl_s40 = leaf_nexthop_acl_s40;
  assign acl_deny_s40 = acl_s40.apply && acl_s40.action.deny;
  assign acl_redirect_s40 = acl_s40.apply && acl_s40.action.redirect;
  assign acl_rule_s40 = acl_s40.apply && acl_s40.hit;

  always_comb begin
    target_s40 = route_s40.result;
    if (acl_redirect_s40) target_s40 = acl_s40.action.target;

    merge_s40.key = route_s40.slot.key;
    merge_s40.seq = route_s40.slot.seq;
    merge_s40.key_num = route_s40.slot.key_num;
    merge_s40.tag = route_s40.tag;
    merge_s40.flow_hash = route_s40.flow_hash;
    merge_s40.pkt_len = route_s40.pkt_len;
    merge_s40.qos = acl_s40.apply ? acl_s40.action.qos : '0;
    merge_s40.acl_hit = acl_rule_s40;
    merge_s40.acl_count = acl_rule_s40 && acl_s40.action.count;
    merge_s40.rule_id = acl_rule_s40 ? acl_s40.rule_id : '0;
    merge_s40.source = acl_redirect_s40 ? SRC_REDIRECT : route_s40.source;
    merge_s40.match_len = acl_redirect_s40 ? '0 : route_s40.match_len;
    merge_s40.status = RES_FORWARD;
    merge_s40.ecmp = target_s40.kind == RES_KIND_ECMP;
    merge_s40.next_hop = target_s40.index;

    if (acl_s40.error || (route_s40.route_enable && route_s40.lookup_error)) begin
      merge_s40.status = RES_LOOKUP_ERROR;
    end else if (acl_deny_s40) begin
      merge_s40.status = RES_DENY;
    end else if (!acl_redirect_s40 && !route_s40.route_enable) begin
      merge_s40.status = RES_BYPASS;
    end else if (!acl_redirect_s40 && !route_s40.hit) begin
      merge_s40.status = RES_NO_ROUTE;
    end else if (target_s40.kind != RES_KIND_NEXT_HOP && target_s40.kind != RES_KIND_ECMP) begin
      // A route kind that no command writes is treated like a failed read
      merge_s40.status = RES_LOOKUP_ERROR;
    end

    if (merge_s40.status != RES_FORWARD) begin
      merge_s40.ecmp = 1'b0;
      merge_s40.next_hop = '0;
      merge_s40.source = SRC_NONE;
      merge_s40.match_len = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_in[40]) record_s41 <= merge_s40;
  end

  // ---------------------------------------------------------------------------
  // STAGE 41: GROUP READ
  // ---------------------------------------------------------------------------
  logic group_read_s41;
  /* verilator lint_off UNUSEDSIGNAL */
  ecmp_group_t group_s43;  // reserved bits
  /* verilator lint_on UNUSEDSIGNAL */
  logic group_error_s43;

  assign group_read_s41 = valid_q[41] && record_s41.key &&
      (record_s41.status == RES_FORWARD) && record_s41.ecmp;

  uaru_ecc_ram #(
      .MemId(MEM_ECMP_GROUP),
      .Depth(EcmpGroupDepth),
      .DataW(EcmpGroupW)
  ) u_group_ram (
      .clk                (clk),
      .rst_n              (rst_n),
      .slot_sm1           (route_nexthop_out_s40.slot),
      .lookup_ram_rd_en_s0(group_read_s41),
      .lookup_ram_addr_s0 (record_s41.next_hop[GroupAddrW-1:0]),
      .ram_lookup_data_s2 (group_s43),
      .ram_lookup_err_s2  (group_error_s43),
      .fabric_ram_head    (nexthop_ram_head),
      .ram_fabric_done    (group_done),
      .ram_fabric_rsp     (group_rsp),
      .fabric_ram_init    (fabric_ram_init),
      .ram_fabric_ecc     (nexthop_fabric_ecc[0])
  );

  always_ff @(posedge clk) begin
    if (valid_q[41]) record_s42 <= record_s41;
  end

  always_ff @(posedge clk) begin
    if (valid_q[42]) record_s43 <= record_s42;
  end

  // ---------------------------------------------------------------------------
  // STAGE 43: SLOT MULTIPLY
  // ---------------------------------------------------------------------------
  record_t group_checked_s43;
  logic [ProductW-1:0] product_s43;
  logic [ProductW-1:0] product_s44;
  logic [NextHopIdxW-1:0] slot_base_s44;

  assign product_s43 = ProductW'(record_s43.flow_hash[HashSliceW-1:0]) *
      ProductW'(group_s43.slot_count);

  always_comb begin
    group_checked_s43 = record_s43;
    if (record_s43.status == RES_FORWARD && record_s43.ecmp) begin
      if (group_error_s43) begin
        group_checked_s43.status = RES_LOOKUP_ERROR;
        group_checked_s43.source = SRC_NONE;
        group_checked_s43.match_len = '0;
      end else if (group_s43.slot_count == '0) begin
        group_checked_s43.status = RES_NO_ROUTE;
      end
    end
    if (group_checked_s43.status != RES_FORWARD) begin
      group_checked_s43.ecmp = 1'b0;
      group_checked_s43.next_hop = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[43]) begin
      record_s44 <= group_checked_s43;
      product_s44 <= product_s43;
      slot_base_s44 <= group_s43.slot_base;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 44: SLOT ADD
  // ---------------------------------------------------------------------------
  record_t member_slot_s44;

  always_comb begin
    member_slot_s44 = record_s44;
    if (record_s44.ecmp) begin
      member_slot_s44.next_hop = slot_base_s44 + NextHopIdxW'(product_s44 >> HashSliceW);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[44]) record_s45 <= member_slot_s44;
  end

  // ---------------------------------------------------------------------------
  // STAGE 45: MEMBER READ
  // ---------------------------------------------------------------------------
  logic member_read_s45;
  logic [EcmpMemberW-1:0] member_s47;
  logic member_error_s47;

  assign member_read_s45 = valid_q[45] && record_s45.key && record_s45.ecmp;

  uaru_ecc_ram #(
      .MemId(MEM_ECMP_MEMBER),
      .Depth(EcmpMemberDepth),
      .DataW(EcmpMemberW)
  ) u_member_ram (
      .clk                (clk),
      .rst_n              (rst_n),
      .slot_sm1           (slot_s44),
      .lookup_ram_rd_en_s0(member_read_s45),
      .lookup_ram_addr_s0 (record_s45.next_hop[MemberAddrW-1:0]),
      .ram_lookup_data_s2 (member_s47),
      .ram_lookup_err_s2  (member_error_s47),
      .fabric_ram_head    (nexthop_ram_head),
      .ram_fabric_done    (member_done),
      .ram_fabric_rsp     (member_rsp),
      .fabric_ram_init    (fabric_ram_init),
      .ram_fabric_ecc     (nexthop_fabric_ecc[1])
  );

  always_ff @(posedge clk) begin
    if (valid_q[45]) record_s46 <= record_s45;
  end

  always_ff @(posedge clk) begin
    if (valid_q[46]) record_s47 <= record_s46;
  end

  // ---------------------------------------------------------------------------
  // STAGE 47: NEXT-HOP READ
  // ---------------------------------------------------------------------------
  record_t member_checked_s47;
  logic next_hop_read_s47;
  /* verilator lint_off UNUSEDSIGNAL */
  next_hop_t next_hop_s49;  // reserved bits
  /* verilator lint_on UNUSEDSIGNAL */
  logic next_hop_error_s49;

  always_comb begin
    member_checked_s47 = record_s47;
    if (record_s47.ecmp) begin
      if (member_error_s47) begin
        member_checked_s47.status = RES_LOOKUP_ERROR;
        member_checked_s47.source = SRC_NONE;
        member_checked_s47.match_len = '0;
        member_checked_s47.next_hop = '0;
      end else begin
        member_checked_s47.next_hop = member_s47;
      end
    end
  end

  assign next_hop_read_s47 = valid_q[47] && record_s47.key &&
      (member_checked_s47.status == RES_FORWARD);

  uaru_ecc_ram #(
      .MemId(MEM_NEXT_HOP),
      .Depth(NextHopDepth),
      .DataW(NextHopW)
  ) u_next_hop_ram (
      .clk                (clk),
      .rst_n              (rst_n),
      .slot_sm1           (slot_s46),
      .lookup_ram_rd_en_s0(next_hop_read_s47),
      .lookup_ram_addr_s0 (member_checked_s47.next_hop[NextHopAddrW-1:0]),
      .ram_lookup_data_s2 (next_hop_s49),
      .ram_lookup_err_s2  (next_hop_error_s49),
      .fabric_ram_head    (nexthop_ram_head),
      .ram_fabric_done    (next_hop_done),
      .ram_fabric_rsp     (next_hop_rsp),
      .fabric_ram_init    (fabric_ram_init),
      .ram_fabric_ecc     (nexthop_fabric_ecc[2])
  );

  always_ff @(posedge clk) begin
    if (valid_q[47]) record_s48 <= member_checked_s47;
  end

  always_ff @(posedge clk) begin
    if (valid_q[48]) record_s49 <= record_s48;
  end

  // ---------------------------------------------------------------------------
  // STAGE 49: RESULT FORMAT
  // ---------------------------------------------------------------------------
  result_t result_s49;
  logic forward_s49;

  assign forward_s49 = (record_s49.status == RES_FORWARD) && !next_hop_error_s49;

  always_comb begin
    result_s49 = '0;
    result_s49.tag = record_s49.tag;
    result_s49.flow_hash = record_s49.flow_hash;
    result_s49.status = record_s49.status;
    result_s49.source = record_s49.source;
    result_s49.match_len = record_s49.match_len;
    result_s49.qos = record_s49.qos;
    result_s49.acl_hit = record_s49.acl_hit;
    result_s49.acl_count = record_s49.acl_count;
    result_s49.rule_id = record_s49.rule_id;
    if (forward_s49) begin
      result_s49.next_hop = record_s49.next_hop;
      result_s49.egress_port = next_hop_s49.egress_port;
      result_s49.rewrite_idx = next_hop_s49.rewrite_idx;
      result_s49.drop = next_hop_s49.drop;
      result_s49.punt = next_hop_s49.punt;
    end else if (record_s49.status == RES_FORWARD) begin
      result_s49.status = RES_LOOKUP_ERROR;
    end

    // A lookup error keeps only the tag and the hash
    if (result_s49.status == RES_LOOKUP_ERROR) begin
      result_s49 = '0;
      result_s49.tag = record_s49.tag;
      result_s49.flow_hash = record_s49.flow_hash;
      result_s49.status = RES_LOOKUP_ERROR;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) nexthop_output_valid_s50 <= 1'b0;
    else if (valid_q[49] || nexthop_output_valid_s50) begin
      nexthop_output_valid_s50 <= valid_q[49] && record_s49.key;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[49]) begin
      nexthop_output_result_s50 <= result_s49;
      nexthop_stats_pkt_len_s50 <= record_s49.pkt_len;
      slot_s50 <= '{
          valid: 1'b1,
          key: record_s49.key,
          seq: record_s49.seq,
          key_num: record_s49.key_num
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
