// Assertions for the route result read and source select.
/* verilator lint_off SYNCASYNCNET */
module uaru_route_result_sva
  import uaru_pkg::*;
  import uaru_trie_pkg::*;
(
    // A checker watches only some fields of the records it is given
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       clk,
    input logic       rst_n,
    input trie_walk_t trie_result_walk_s37,
    input logic       result_ram_rd_en_s37,
    input route_out_t route_nexthop_out_s40
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [1:0] warm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) warm <= '0;
    else if (warm != 2'd3) warm <= warm + 2'd1;
  end

  // RESULT READ
  assert property (@(posedge clk) disable iff (!rst_n)
    result_ram_rd_en_s37 |-> trie_result_walk_s37.key.slot.valid
      && trie_result_walk_s37.key.slot.key && !trie_result_walk_s37.error);

  assert property (@(posedge clk) disable iff (!rst_n)
    warm == 2'd3 |-> route_nexthop_out_s40.slot.valid == $past(
      trie_result_walk_s37.key.slot.valid, 3
  ));

  // SOURCE SELECT
  assert property (@(posedge clk) disable iff (!rst_n)
    route_nexthop_out_s40.slot.valid |-> route_nexthop_out_s40.hit == (
      route_nexthop_out_s40.source != SRC_NONE));

  assert property (@(posedge clk) disable iff (!rst_n)
    route_nexthop_out_s40.slot.valid && route_nexthop_out_s40.lookup_error
      |-> !route_nexthop_out_s40.hit);

  assert property (@(posedge clk) disable iff (!rst_n)
    route_nexthop_out_s40.slot.valid && !route_nexthop_out_s40.slot.key
      |-> !route_nexthop_out_s40.hit && !route_nexthop_out_s40.lookup_error);

  assert property (@(posedge clk) disable iff (!rst_n)
    route_nexthop_out_s40.slot.valid && route_nexthop_out_s40.slot.key
      && !route_nexthop_out_s40.route_enable
      |-> !route_nexthop_out_s40.hit && !route_nexthop_out_s40.lookup_error);

  assert property (@(posedge clk) disable iff (!rst_n)
    route_nexthop_out_s40.slot.valid && route_nexthop_out_s40.hit
      |-> (route_nexthop_out_s40.match_len == '0) == (route_nexthop_out_s40.source == SRC_DEFAULT));

endmodule

bind uaru_route_result uaru_route_result_sva u_uaru_route_result_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .trie_result_walk_s37 (trie_result_walk_s37),
    .result_ram_rd_en_s37 (result_ram_rd_en_s37),
    .route_nexthop_out_s40(route_nexthop_out_s40)
);
