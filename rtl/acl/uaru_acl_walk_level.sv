// One ACL walker level: bank read, node decode and the next bank's address.
module uaru_acl_walk_level
  import uaru_pkg::*;
  import uaru_acl_walk_pkg::*;
#(
    parameter  int unsigned Level    = 2,
    localparam int unsigned Depth    = mem_depth(acl_level_mem(Level)),
    localparam int unsigned DataW    = mem_data_w(acl_level_mem(Level)),
    localparam int unsigned RamAddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  acl_walk_t                parent_level_walk_sm1,
    output logic                     level_ram_rd_en_sm1,
    output logic      [RamAddrW-1:0] level_ram_addr_sm1,
    input  logic      [   DataW-1:0] ram_level_data_s2,
    input  logic                     ram_level_err_s2,
    output acl_walk_t                level_child_walk_s2     // sm1 of the next bank
);

  localparam logic HasChild = Level < AclLevels;
  localparam int unsigned ChildDepth = HasChild ? mem_depth(acl_level_mem(Level + 1)) : 0;
  localparam int unsigned BlockEndW = AclNodeAddrW + 2;

  acl_walk_t walk_sm1;
  acl_walk_t walk_s0;
  acl_walk_t walk_s1;
  acl_walk_t walk_s2;
  logic      valid_sm1;
  logic      valid_s0;
  logic      valid_s1;
  logic      valid_s2;

  // ---------------------------------------------------------------------------
  // ADDRESS STAGE
  // ---------------------------------------------------------------------------
  assign walk_sm1 = parent_level_walk_sm1;
  assign valid_sm1 = walk_sm1.key.slot.valid;

  assign level_ram_rd_en_sm1 = valid_sm1 && walk_sm1.key.slot.key && walk_sm1.read;
  assign level_ram_addr_sm1 = RamAddrW'(walk_sm1.addr);

  // ---------------------------------------------------------------------------
  // STAGE REGISTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      if (valid_sm1 || valid_s0) valid_s0 <= valid_sm1;
      if (valid_s0 || valid_s1) valid_s1 <= valid_s0;
      if (valid_s1 || valid_s2) valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_sm1) walk_s0 <= walk_sm1;
  end

  always_ff @(posedge clk) begin
    if (valid_s0) walk_s1 <= walk_s0;
  end

  always_ff @(posedge clk) begin
    if (valid_s1) walk_s2 <= walk_s1;
  end

  // ---------------------------------------------------------------------------
  // NODE STAGE
  // ---------------------------------------------------------------------------
  // Reserved node bits are never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [AclNodeW-1:0] node_s2;
  acl_internal_t                internal_s2;
  acl_leaf_t                    leaf_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         node_ok_s2;
  logic                         apply_s2;
  logic                         error_s2;
  acl_action_t                  default_action_s2;
  logic                         child_wanted_s2;
  logic                         block_beyond_s2;
  logic                         leaf_wanted_s2;
  logic                         row_beyond_s2;

  if (Level == 1) begin : g_root
    acl_root_t root_s2;
    logic      root_ok_s2;
    logic      family_bad_s2;

    // A root of the other family is an error, and its tree is not walked
    assign root_s2 = acl_root_t'(ram_level_data_s2);
    assign root_ok_s2 = walk_s2.read && !ram_level_err_s2 && root_s2.valid;
    assign family_bad_s2 = root_ok_s2 && (root_s2.family != walk_s2.key.family);
    assign node_s2 = root_s2.node;
    assign node_ok_s2 = root_ok_s2 && !family_bad_s2;
    assign apply_s2 = root_ok_s2;
    assign error_s2 = (walk_s2.read && ram_level_err_s2) || family_bad_s2;
    assign default_action_s2 = root_ok_s2 ? root_s2.default_action : '0;
  end else begin : g_node
    assign node_s2 = ram_level_data_s2;
    assign node_ok_s2 = walk_s2.read && !ram_level_err_s2;
    assign apply_s2 = walk_s2.apply;
    assign error_s2 = walk_s2.error || (walk_s2.read && ram_level_err_s2);
    assign default_action_s2 = walk_s2.default_action;
  end

  assign internal_s2 = acl_internal_t'(node_s2);
  assign leaf_s2 = acl_leaf_t'(node_s2);

  // ---------------------------------------------------------------------------
  // POINTER RANGE
  // ---------------------------------------------------------------------------
  // The block check needs only the node word, so it runs beside the child
  // index and joins the read enable at the end. A child block beyond the next
  // bank, or a leaf row beyond the lanes, ends the walk with an error.
  assign child_wanted_s2 = HasChild && node_ok_s2 && (internal_s2.kind == ACL_NODE_INTERNAL);
  assign leaf_wanted_s2 = node_ok_s2 && (leaf_s2.kind == ACL_NODE_LEAF);
  assign row_beyond_s2 = 32'(leaf_s2.row) >= AclRows;

  if (HasChild) begin : g_block_range
    logic [  CutShiftW:0] total_width;
    logic [BlockEndW-1:0] block_end;

    assign total_width = (CutShiftW + 1)'(internal_s2.cut0.width) +
        (CutShiftW + 1)'(internal_s2.cut1.width) + (CutShiftW + 1)'(internal_s2.cut2.width);
    assign block_end = BlockEndW'(internal_s2.child_base) + (BlockEndW'(1) << total_width[$clog2(
        AclCutIdxMaxW+1
    )-1:0]);
    assign block_beyond_s2 = (total_width > (CutShiftW + 1)'(AclCutIdxMaxW)) ||
        (32'(block_end) > ChildDepth);
  end else begin : g_no_block
    assign block_beyond_s2 = 1'b0;
  end

  // The child address is the longest path of the walker: correction, field
  // and window select, the join of the cuts and a 12-bit add, in front of the
  // next bank's pin registers. The last bank has no child, so it is left out.
  always_comb begin
    level_child_walk_s2 = walk_s2;
    level_child_walk_s2.key.slot.valid = valid_s2;
    level_child_walk_s2.apply = apply_s2;
    level_child_walk_s2.error = error_s2 || (child_wanted_s2 && block_beyond_s2)
        || (leaf_wanted_s2 && row_beyond_s2);
    level_child_walk_s2.default_action = default_action_s2;
    level_child_walk_s2.read = child_wanted_s2 && !block_beyond_s2;
    level_child_walk_s2.addr = '0;
    if (HasChild) begin
      level_child_walk_s2.addr = internal_s2.child_base +
          AclNodeAddrW'(acl_child_index(walk_s2.key, internal_s2));
    end

    // Kind 3, and an internal node in the last bank, end the walk like an empty node
    if (node_ok_s2 && (leaf_s2.kind == ACL_NODE_LEAF)) begin
      level_child_walk_s2.leaf = 1'b1;
      level_child_walk_s2.row = leaf_s2.row;
      level_child_walk_s2.slot_mask = leaf_s2.slot_mask;
    end
    if (Level == 1) begin
      level_child_walk_s2.leaf = node_ok_s2 && (leaf_s2.kind == ACL_NODE_LEAF);
    end
  end

endmodule
