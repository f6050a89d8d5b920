// Assertions for one trie level.
/* verilator lint_off SYNCASYNCNET */
module uaru_trie_level_sva
  import uaru_pkg::*;
  import uaru_trie_pkg::*;
#(
    parameter int unsigned Level = 2
) (
    // A checker watches only some fields of the records it is given
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                          clk,
    input logic                          rst_n,
    input trie_walk_t                    parent_level_walk_sm1,
    input logic                          level_ram_rd_en_sm1,
    input logic                          ram_level_err_s2,
    input trie_walk_t                    level_child_walk_s2,
    input trie_node_t                    node_s2,
    input logic       [ChildOffsetW-1:0] child_offset_s2
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned FirstLen = Stride * (Level - 1);
  localparam int unsigned ChildDepth = (Level < NumTrieLevel) ? mem_depth(trie_mem(Level + 1)) : 0;

  // Records leave exactly three cycles after they enter, counted from reset
  logic [1:0] warm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) warm <= '0;
    else if (warm != 2'd3) warm <= warm + 2'd1;
  end

  // BANK READ
  assert property (@(posedge clk) disable iff (!rst_n)
    level_ram_rd_en_sm1 |-> parent_level_walk_sm1.key.slot.valid
      && parent_level_walk_sm1.key.slot.key && parent_level_walk_sm1.read);

  // RECORD FLOW
  assert property (@(posedge clk) disable iff (!rst_n)
    warm == 2'd3 |-> level_child_walk_s2.key.slot.valid == $past(
      parent_level_walk_sm1.key.slot.valid, 3
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
    warm == 2'd3 && level_child_walk_s2.key.slot.valid |-> level_child_walk_s2.key == $past(
      parent_level_walk_sm1.key, 3
  ));

  // WALK RULES
  assert property (@(posedge clk) disable iff (!rst_n)
    warm == 2'd3 && level_child_walk_s2.key.slot.valid && level_child_walk_s2.read |-> $past(
      level_ram_rd_en_sm1, 3
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
    warm == 2'd3 && level_child_walk_s2.key.slot.valid && level_child_walk_s2.pending.valid
      |-> $past(
      level_ram_rd_en_sm1, 3
  ) && !ram_level_err_s2);

  assert property (@(posedge clk) disable iff (!rst_n)
    warm == 2'd3 && level_child_walk_s2.key.slot.valid && $past(
      parent_level_walk_sm1.error, 3
  ) |-> level_child_walk_s2.error);

  assert property (@(posedge clk) disable iff (!rst_n)
    level_child_walk_s2.key.slot.valid && level_child_walk_s2.key.family == FAMILY_IPV4
      && Level >= Ipv4TrieLevels |-> !level_child_walk_s2.read);

  assert property (@(posedge clk) disable iff (!rst_n)
    level_child_walk_s2.key.slot.valid && Level == NumTrieLevel |-> !level_child_walk_s2.read);

  // CHILD ADDRESS
  // The carry select must equal a plain add of the offset to the base
  assert property (@(posedge clk) disable iff (!rst_n)
    level_child_walk_s2.key.slot.valid && level_child_walk_s2.read
      |-> level_child_walk_s2.child_addr == node_s2.child_base + ChildBaseW'(child_offset_s2));

  // The child read lies inside the next bank, without a wrap of the add
  if (Level < NumTrieLevel) begin : g_child_range
    assert property (@(posedge clk) disable iff (!rst_n)
      level_child_walk_s2.key.slot.valid && level_child_walk_s2.read
        |-> 32'(node_s2.child_base) + 32'(child_offset_s2) < ChildDepth);
  end

  // MATCH LENGTH
  assert property (@(posedge clk) disable iff (!rst_n)
    level_child_walk_s2.key.slot.valid && level_child_walk_s2.pending.valid
      |-> level_child_walk_s2.pending.length > PrefixLenW'(FirstLen)
      && level_child_walk_s2.pending.length <= PrefixLenW'(FirstLen + Stride));

  assert property (@(posedge clk) disable iff (!rst_n)
    level_child_walk_s2.key.slot.valid && level_child_walk_s2.pending.valid
      |-> level_child_walk_s2.pending.length <= PrefixLenW'(
      (level_child_walk_s2.key.family == FAMILY_IPV4) ? MaxIpv4TrieLen : MaxIpv6TrieLen
  ));

endmodule

bind uaru_trie_level uaru_trie_level_sva #(
    .Level(Level)
) u_uaru_trie_level_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .parent_level_walk_sm1(parent_level_walk_sm1),
    .level_ram_rd_en_sm1  (level_ram_rd_en_sm1),
    .ram_level_err_s2     (ram_level_err_s2),
    .level_child_walk_s2  (level_child_walk_s2),
    .node_s2              (node_s2),
    .child_offset_s2      (child_offset_s2)
);
