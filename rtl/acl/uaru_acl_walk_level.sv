// One ACL walker level: bank read, node decode and cut extraction.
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
    input  acl_walk_t                parent_level_walk_s0,
    output logic                     level_ram_rd_en_s0,
    output logic      [RamAddrW-1:0] level_ram_addr_s0,
    input  logic      [   DataW-1:0] ram_level_data_s2,
    input  logic                     ram_level_err_s2,
    output slot_t                    level_child_slot_s2,  // slot_sm1 of the next bank
    output acl_walk_t                level_child_walk_s3
);

  localparam logic HasChild = Level < AclLevels;

  acl_walk_t walk_s0;
  acl_walk_t walk_s1;
  acl_walk_t walk_s2;
  acl_walk_t walk_next_s2;
  acl_walk_t walk_s3;
  logic      valid_s0;
  logic      valid_s1;
  logic      valid_s2;
  logic      valid_s3;

  // ---------------------------------------------------------------------------
  // ACCESS STAGE
  // ---------------------------------------------------------------------------
  assign walk_s0 = parent_level_walk_s0;
  assign valid_s0 = walk_s0.key.slot.valid;

  assign level_ram_rd_en_s0 = valid_s0 && walk_s0.key.slot.key && walk_s0.read;

  if (Level == 1) begin : g_root_addr
    assign level_ram_addr_s0 = RamAddrW'({walk_s0.key.table_id, walk_s0.key.version});
  end else begin : g_child_addr
    assign level_ram_addr_s0 = RamAddrW'(walk_s0.child_base) + RamAddrW'(acl_child_index(walk_s0));
  end

  // ---------------------------------------------------------------------------
  // STAGE REGISTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      if (valid_s0 || valid_s1) valid_s1 <= valid_s0;
      if (valid_s1 || valid_s2) valid_s2 <= valid_s1;
      if (valid_s2 || valid_s3) valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0) walk_s1 <= walk_s0;
  end

  always_ff @(posedge clk) begin
    if (valid_s1) walk_s2 <= walk_s1;
  end

  always_ff @(posedge clk) begin
    if (valid_s2) walk_s3 <= walk_next_s2;
  end

  always_comb begin
    level_child_slot_s2 = walk_s2.key.slot;
    level_child_slot_s2.valid = valid_s2;
  end

  always_comb begin
    level_child_walk_s3 = walk_s3;
    level_child_walk_s3.key.slot.valid = valid_s3;
  end

  // ---------------------------------------------------------------------------
  // NODE STAGE
  // ---------------------------------------------------------------------------
  // Only the cut bits are extracted here. The join and the child base add
  // wait for the next access stage, so no stage chains correction, cut
  // select and add.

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

  // Kind 3, and an internal node in the last bank, end the walk like an empty node
  always_comb begin
    walk_next_s2 = walk_s2;
    walk_next_s2.apply = apply_s2;
    walk_next_s2.error = error_s2;
    walk_next_s2.default_action = default_action_s2;
    walk_next_s2.read = HasChild && node_ok_s2 && (internal_s2.kind == ACL_NODE_INTERNAL);
    walk_next_s2.child_base = internal_s2.child_base;
    walk_next_s2.cut0_bits = acl_cut_bits(walk_s2.key, internal_s2.cut0);
    walk_next_s2.cut1_bits = acl_cut_bits(walk_s2.key, internal_s2.cut1);
    walk_next_s2.cut2_bits = acl_cut_bits(walk_s2.key, internal_s2.cut2);
    walk_next_s2.cut0_shift = CutShiftW'(internal_s2.cut1.width) + CutShiftW'(internal_s2.cut2.width);
    walk_next_s2.cut1_shift = internal_s2.cut2.width;
    if (node_ok_s2 && (leaf_s2.kind == ACL_NODE_LEAF)) begin
      walk_next_s2.leaf = 1'b1;
      walk_next_s2.row = leaf_s2.row;
      walk_next_s2.slot_mask = leaf_s2.slot_mask;
    end
    if (Level == 1) begin
      walk_next_s2.leaf = node_ok_s2 && (leaf_s2.kind == ACL_NODE_LEAF);
    end
  end

endmodule
