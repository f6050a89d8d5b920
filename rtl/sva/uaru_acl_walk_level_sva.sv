// Assertions for one ACL walker level.
/* verilator lint_off SYNCASYNCNET */
module uaru_acl_walk_level_sva
  import uaru_pkg::*;
  import uaru_acl_walk_pkg::*;
#(
    parameter int unsigned Level = 2
) (
    // A checker watches only some fields of the records it is given
    /* verilator lint_off UNUSEDSIGNAL */
    input logic          clk,
    input logic          rst_n,
    input acl_walk_t     parent_level_walk_sm1,
    input logic          level_ram_rd_en_sm1,
    input logic          ram_level_err_s2,
    input acl_walk_t     level_child_walk_s2,
    input acl_key_t      key_s2,
    input acl_internal_t internal_s2
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned ChildDepth = (Level < AclLevels) ? mem_depth(
      acl_level_mem(Level + 1)
  ) : 0;

  // Records leave exactly three cycles after they enter, counted from reset
  logic [1:0] warm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) warm <= '0;
    else if (warm != 2'd3) warm <= warm + 2'd1;
  end

  // BANK READ
  a_read_needs_key :
  assert property (@(posedge clk) disable iff (!rst_n)
    level_ram_rd_en_sm1 |-> parent_level_walk_sm1.key.slot.valid && parent_level_walk_sm1.key.slot.key
      && parent_level_walk_sm1.read);

  a_no_read_after_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    parent_level_walk_sm1.key.slot.valid && parent_level_walk_sm1.read |->
      !parent_level_walk_sm1.leaf && !parent_level_walk_sm1.error);

  // RECORD FLOW
  a_valid_three :
  assert property (@(posedge clk) disable iff (!rst_n)
    warm == 2'd3 |-> level_child_walk_s2.key.slot.valid == $past(
      parent_level_walk_sm1.key.slot.valid, 3
  ));

  a_key_three :
  assert property (@(posedge clk) disable iff (!rst_n)
    warm == 2'd3 && level_child_walk_s2.key.slot.valid |-> level_child_walk_s2.key == $past(
      parent_level_walk_sm1.key, 3
  ));

  // WALK RULES
  a_child_read_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    warm == 2'd3 && level_child_walk_s2.key.slot.valid && level_child_walk_s2.read |-> $past(
      level_ram_rd_en_sm1, 3
  ) && !ram_level_err_s2);

  a_last_level_no_child :
  assert property (@(posedge clk) disable iff (!rst_n)
    level_child_walk_s2.key.slot.valid && Level == AclLevels |-> !level_child_walk_s2.read);

  a_error_is_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
    warm == 2'd3 && level_child_walk_s2.key.slot.valid && $past(
      parent_level_walk_sm1.error, 3
  ) |-> level_child_walk_s2.error);

  a_leaf_is_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    warm == 2'd3 && level_child_walk_s2.key.slot.valid && Level > 1 && $past(
      parent_level_walk_sm1.leaf, 3
  ) |-> level_child_walk_s2.leaf && level_child_walk_s2.row == $past(
      parent_level_walk_sm1.row, 3
  ) && level_child_walk_s2.slot_mask == $past(
      parent_level_walk_sm1.slot_mask, 3
  ));

  a_apply_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    warm == 2'd3 && level_child_walk_s2.key.slot.valid && Level > 1 |->
      level_child_walk_s2.apply == $past(
      parent_level_walk_sm1.apply, 3
  ) && level_child_walk_s2.default_action == $past(
      parent_level_walk_sm1.default_action, 3
  ));

  // POINTER RANGE
  // The child word is inside the next bank without a wrap of the add, and a
  // leaf that the matcher may read names a row inside the lanes.
  if (Level < AclLevels) begin : g_child_range
    a_child_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      level_child_walk_s2.key.slot.valid && level_child_walk_s2.read
        |-> 32'(internal_s2.child_base) + 32'(acl_child_index(
        key_s2, internal_s2
    )) < ChildDepth);
  end

  a_leaf_row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    level_child_walk_s2.key.slot.valid && level_child_walk_s2.leaf && !level_child_walk_s2.error
      |-> 32'(level_child_walk_s2.row) < AclRows);

  a_no_leaf_without_apply :
  assert property (@(posedge clk) disable iff (!rst_n)
    level_child_walk_s2.key.slot.valid && level_child_walk_s2.key.slot.key &&
      level_child_walk_s2.leaf |-> level_child_walk_s2.apply);

endmodule

bind uaru_acl_walk_level uaru_acl_walk_level_sva #(
    .Level(Level)
) u_acl_walk_level_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .parent_level_walk_sm1(parent_level_walk_sm1),
    .level_ram_rd_en_sm1  (level_ram_rd_en_sm1),
    .ram_level_err_s2     (ram_level_err_s2),
    .level_child_walk_s2  (level_child_walk_s2),
    .key_s2               (walk_s2.key),
    .internal_s2          (internal_s2)
);
