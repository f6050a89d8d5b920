// Format checks and the maintenance access of one ACL command.
module uaru_acl_cmd_check
  import uaru_pkg::*;
(
    // Each opcode reads its own fields of the command
    /* verilator lint_off UNUSEDSIGNAL */
    input  cmd_t       cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       check_bad,
    output maint_req_t check_req
);

  localparam int unsigned CutWidthW = 4;
  localparam int unsigned CutEndW = 8;  // offset + width, up to 142
  localparam int unsigned MaskCountW = $clog2(AclSlotsPerRow + 1);
  localparam int unsigned BlockEndW = AclNodeAddrW + 2;
  localparam int unsigned HalfMaskW = AclSlotsPerRow / 2;
  localparam logic [3:0] FirstNodeLevel = 4'd2;
  localparam logic [3:0] LastNodeLevel = 4'(AclLevels);
  localparam logic [5:0] MaxIpv4Len = 6'd32;
  localparam logic [7:0] MaxIpv6Len = 8'd128;

  // ---------------------------------------------------------------------------
  // NODE WORD
  // ---------------------------------------------------------------------------
  function automatic logic [CutEndW-1:0] field_width(input acl_field_e field);
    unique case (field)
      ACL_F_SRC_ADDR, ACL_F_DST_ADDR: return CutEndW'(AddrW);
      ACL_F_SRC_PORT, ACL_F_DST_PORT: return CutEndW'(PortW);
      ACL_F_PROTO: return CutEndW'(ProtoW);
      ACL_F_DSCP: return CutEndW'(DscpW);
      ACL_F_TCP_FLAGS: return CutEndW'(TcpFlagsW);
      ACL_F_PORT_CLASS: return CutEndW'(PortClassW);
      default: return '0;
    endcase
  endfunction

  // A cut of width 0 is unused, and its field and offset are ignored
  function automatic logic cut_bad(input acl_cut_t cut);
    return (cut.width != '0) &&
        ((CutEndW'(cut.offset) + CutEndW'(cut.width)) > field_width(cut.field));
  endfunction

  // The family is known only for a root's node
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic node_bad(input logic [AclNodeW-1:0] node, input logic last_level,
                                    input logic ipv6_root);
    acl_internal_t internal;
    acl_leaf_t leaf;
    logic [CutWidthW+1:0] total_width;
    logic [BlockEndW-1:0] block_end;
    logic [MaskCountW-1:0] mask_count;
    logic bad;
    internal = acl_internal_t'(node);
    leaf = acl_leaf_t'(node);
    total_width = (CutWidthW + 2)'(internal.cut0.width) + (CutWidthW + 2)'(internal.cut1.width) +
        (CutWidthW + 2)'(internal.cut2.width);
    block_end = BlockEndW'(internal.child_base) + (BlockEndW'(1) << total_width[3:0]);
    mask_count = MaskCountW'($countones(leaf.slot_mask));
    bad = 1'b0;
    unique case (internal.kind)
      ACL_NODE_INTERNAL: begin
        bad = last_level || cut_bad(internal.cut0) || cut_bad(internal.cut1) ||
            cut_bad(internal.cut2) || (total_width > (CutWidthW + 2)'(AclCutIdxMaxW)) ||
            (32'(block_end) > AclNodeDepth);
      end
      ACL_NODE_LEAF: begin
        bad = (32'(leaf.row) >= AclRows) || (mask_count > MaskCountW'(AclMaxLeafRules)) ||
            (ipv6_root && (leaf.slot_mask[AclSlotsPerRow-1:HalfMaskW] != '0));
      end
      ACL_NODE_EMPTY: bad = 1'b0;
      default: bad = 1'b1;
    endcase
    return bad;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // ACTIONS AND RULES
  // ---------------------------------------------------------------------------
  // A redirect names a next hop or an ECMP group inside its table
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic action_bad(input acl_action_t action);
    return action.redirect && !route_res_valid(action.target);
  endfunction

  // A counted rule needs a counter word of its own
  function automatic logic counter_bad(input acl_action_t action,
                                       input logic [RuleIdW-1:0] rule_id);
    return action.count && !rule_counter_in_range(rule_id);
  endfunction

  function automatic logic rule4_bad(input acl_rule4_t rule);
    return rule.valid && ((rule.src_len > MaxIpv4Len) || (rule.dst_len > MaxIpv4Len) ||
                          action_bad(rule.action) || counter_bad(rule.action, rule.rule_id));
  endfunction

  function automatic logic rule6_bad(input acl_rule6_t rule);
    return rule.valid && ((rule.src_len > MaxIpv6Len) || (rule.dst_len > MaxIpv6Len) ||
                          action_bad(rule.action) || counter_bad(rule.action, rule.rule_id));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // DECODE
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_acl_node_t   node_cmd;
  cmd_acl_root_t   root_cmd;
  cmd_acl_rule_t   rule_cmd;
  cmd_acl_switch_t switch_cmd;
  acl_root_t       root_word;
  acl_rule4_t      rule4_low;
  acl_rule4_t      rule4_high;
  acl_rule6_t      rule6;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            level_bad;

  assign node_cmd = cmd_acl_node_t'(cmd.payload);
  assign root_cmd = cmd_acl_root_t'(cmd.payload);
  assign rule_cmd = cmd_acl_rule_t'(cmd.payload);
  assign switch_cmd = cmd_acl_switch_t'(cmd.payload);
  assign root_word = acl_root_t'(root_cmd.root);
  assign rule4_low = acl_rule4_t'(rule_cmd.word[AclRule4W-1:0]);
  assign rule4_high = acl_rule4_t'(rule_cmd.word[2*AclRule4W-1:AclRule4W]);
  assign rule6 = acl_rule6_t'(rule_cmd.word);
  assign level_bad = (node_cmd.level < FirstNodeLevel) || (node_cmd.level > LastNodeLevel);

  always_comb begin
    check_req = '0;
    check_req.requester = REQ_ACL;
    check_req.write = 1'b1;
    check_req.commit = 1'b1;
    check_bad = 1'b0;
    unique case (cmd.opcode)
      OP_ACL_NODE: begin
        check_req.mem = acl_level_mem(32'(node_cmd.level));
        check_req.addr = MaintAddrW'(node_cmd.addr);
        check_req.wdata = MaintDataW'(node_cmd.node);
        check_bad = level_bad || (32'(node_cmd.addr) >= AclNodeDepth) ||
            node_bad(node_cmd.node, node_cmd.level == LastNodeLevel, 1'b0);
      end
      OP_ACL_ROOT: begin
        check_req.mem = MEM_ACL_ROOT;
        check_req.addr = MaintAddrW'({root_cmd.table_id, root_cmd.version});
        check_req.wdata = MaintDataW'(root_cmd.root);
        check_bad = root_word.valid && (action_bad(root_word.default_action) || node_bad(
                                        root_word.node, 1'b0, root_word.family == FAMILY_IPV6));
      end
      OP_ACL_RULE: begin
        check_req.mem = acl_lane_mem(32'(rule_cmd.lane));
        check_req.addr = MaintAddrW'(rule_cmd.row);
        check_req.wdata = MaintDataW'(rule_cmd.word);
        check_bad = (32'(rule_cmd.row) >= AclRows) || ((rule_cmd.family == FAMILY_IPV4) ?
            (rule4_bad(rule4_low) || rule4_bad(rule4_high)) : rule6_bad(rule6));
      end
      OP_ACL_SWITCH: begin
        check_req.mem  = MEM_ACL_VERSION;
        check_req.addr = MaintAddrW'(switch_cmd.table_id);
      end
      default: check_bad = 1'b1;
    endcase
  end

endmodule
