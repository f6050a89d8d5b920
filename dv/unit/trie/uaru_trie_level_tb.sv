// Two chained trie levels with their node words driven by the testbench.
module uaru_trie_level_tb
  import uaru_pkg::*;
  import uaru_trie_pkg::*;
#(
    parameter  int unsigned Level       = 5,
    localparam int unsigned FirstDepth  = mem_depth(trie_mem(Level)),
    localparam int unsigned SecondDepth = mem_depth(trie_mem(Level + 1)),
    localparam int unsigned FirstAddrW  = $clog2(FirstDepth),
    localparam int unsigned SecondAddrW = $clog2(SecondDepth)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  trie_walk_t                   tb_first_walk_s0,
    output logic                         first_tb_rd_en_s0,
    output logic       [ FirstAddrW-1:0] first_tb_addr_s0,
    input  logic       [  TrieNodeW-1:0] tb_first_node_s2,
    input  logic                         tb_first_err_s2,
    output logic                         second_tb_rd_en_s3,
    output logic       [SecondAddrW-1:0] second_tb_addr_s3,
    input  logic       [  TrieNodeW-1:0] tb_second_node_s5,
    input  logic                         tb_second_err_s5,
    output trie_walk_t                   second_tb_walk_s6,
    output trie_best_t                   second_tb_best_s6
);

  trie_walk_t first_second_walk_s3;

  uaru_trie_level #(
      .Level(Level)
  ) u_first (
      .clk                 (clk),
      .rst_n               (rst_n),
      .parent_level_walk_s0(tb_first_walk_s0),
      .level_ram_rd_en_s0  (first_tb_rd_en_s0),
      .level_ram_addr_s0   (first_tb_addr_s0),
      .ram_level_node_s2   (tb_first_node_s2),
      .ram_level_err_s2    (tb_first_err_s2),
      .level_child_slot_s2 (),
      .level_child_walk_s3 (first_second_walk_s3)
  );

  uaru_trie_level #(
      .Level(Level + 1)
  ) u_second (
      .clk                 (clk),
      .rst_n               (rst_n),
      .parent_level_walk_s0(first_second_walk_s3),
      .level_ram_rd_en_s0  (second_tb_rd_en_s3),
      .level_ram_addr_s0   (second_tb_addr_s3),
      .ram_level_node_s2   (tb_second_node_s5),
      .ram_level_err_s2    (tb_second_err_s5),
      .level_child_slot_s2 (),
      .level_child_walk_s3 (second_tb_walk_s6)
  );

  assign second_tb_best_s6 = trie_resolve(second_tb_walk_s6.pending, second_tb_walk_s6.best);

endmodule
