// Assertions for the route result read and source select.
/* verilator lint_off SYNCASYNCNET */
module uaru_route_result_sva
  import uaru_pkg::*;
  import uaru_trie_pkg::*;
(
    // A checker watches only some fields of the records it is given
    /* verilator lint_off UNUSEDSIGNAL */
    input logic         clk,
    input logic         rst_n,
    input trie_walk_t   trie_result_walk_s37,
    input slot_t        result_ram_slot_s38,
    input logic         result_ram_rd_en_s38,
    input logic         host_result_valid_s39,
    input table_match_t host_result_match_s39,
    input logic         lp_result_valid_s39,
    input logic         result_ecc_drop_s41,
    input logic         valid_s41,
    input logic         read_s41,
    input logic         beyond_s41,
    input route_out_t   route_nexthop_out_s42
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Delay = StageRouteOut - (StageTrieOut - 1);  // 5

  typedef struct packed {
    slot_t slot;
    logic  route_enable;
    logic  error;
  } sent_t;

  logic  [2:0] warm;
  sent_t       sent [1:Delay];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) warm <= '0;
    else if (warm != 3'(Delay)) warm <= warm + 3'd1;
  end

  always_ff @(posedge clk) begin
    sent[1] <= '{
        trie_result_walk_s37.key.slot,
        trie_result_walk_s37.key.route_enable,
        trie_result_walk_s37.error
    };
    for (int i = 2; i <= Delay; i++) sent[i] <= sent[i-1];
  end

  // RESULT READ
  assert property (@(posedge clk) disable iff (!rst_n)
    warm >= 3'd1 |-> result_ram_slot_s38.valid == sent[1].slot.valid);

  assert property (@(posedge clk) disable iff (!rst_n)
    warm >= 3'd1 && sent[1].slot.valid |-> result_ram_slot_s38 == sent[1].slot);

  assert property (@(posedge clk) disable iff (!rst_n)
    warm >= 3'd1 && result_ram_rd_en_s38 |-> sent[1].slot.valid && sent[1].slot.key
      && !sent[1].error);

  // HOST AND LONG-PREFIX MATCHES
  // A match record comes only with a key that looks up routes, in the stage
  // the source select takes it.
  assert property (@(posedge clk) disable iff (!rst_n)
    warm >= 3'd2 && host_result_valid_s39 |-> sent[2].slot.valid && sent[2].slot.key
      && sent[2].route_enable);

  assert property (@(posedge clk) disable iff (!rst_n)
    warm >= 3'd2 && lp_result_valid_s39 |-> sent[2].slot.valid && sent[2].slot.key
      && sent[2].route_enable);

  assert property (@(posedge clk) disable iff (!rst_n) warm >= 3'd5 && $past(
      host_result_valid_s39 && host_result_match_s39.hit, 3
  ) |-> route_nexthop_out_s42.lookup_error || route_nexthop_out_s42.source == SRC_HOST);

  assert property (@(posedge clk) disable iff (!rst_n)
    warm >= 3'd4 && result_ecc_drop_s41 |-> $past(
      result_ram_rd_en_s38, 3
  ));

  // A result word beyond the memory is never used, and its read reports nothing
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s41 && read_s41 && beyond_s41 |-> result_ecc_drop_s41);

  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s41 && read_s41 && beyond_s41 |=> route_nexthop_out_s42.source != SRC_TRIE);

  // OUTPUT
  assert property (@(posedge clk) disable iff (!rst_n)
    warm == 3'(Delay) |-> route_nexthop_out_s42.slot.valid == sent[Delay].slot.valid);

  // SOURCE SELECT
  assert property (@(posedge clk) disable iff (!rst_n)
    route_nexthop_out_s42.slot.valid |-> route_nexthop_out_s42.hit == (
      route_nexthop_out_s42.source != SRC_NONE));

  assert property (@(posedge clk) disable iff (!rst_n)
    route_nexthop_out_s42.slot.valid && route_nexthop_out_s42.lookup_error
      |-> !route_nexthop_out_s42.hit);

  assert property (@(posedge clk) disable iff (!rst_n)
    route_nexthop_out_s42.slot.valid && !route_nexthop_out_s42.slot.key
      |-> !route_nexthop_out_s42.hit && !route_nexthop_out_s42.lookup_error);

  assert property (@(posedge clk) disable iff (!rst_n)
    route_nexthop_out_s42.slot.valid && route_nexthop_out_s42.slot.key
      && !route_nexthop_out_s42.route_enable
      |-> !route_nexthop_out_s42.hit && !route_nexthop_out_s42.lookup_error);

  assert property (@(posedge clk) disable iff (!rst_n)
    route_nexthop_out_s42.slot.valid && route_nexthop_out_s42.hit
      |-> (route_nexthop_out_s42.match_len == '0) == (route_nexthop_out_s42.source == SRC_DEFAULT));

endmodule

bind uaru_route_result uaru_route_result_sva u_uaru_route_result_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .trie_result_walk_s37 (trie_result_walk_s37),
    .result_ram_slot_s38  (result_ram_slot_s38),
    .result_ram_rd_en_s38 (result_ram_rd_en_s38),
    .host_result_valid_s39(host_result_valid_s39),
    .host_result_match_s39(host_result_match_s39),
    .lp_result_valid_s39  (lp_result_valid_s39),
    .result_ecc_drop_s41  (result_ecc_drop_s41),
    .valid_s41            (valid_s41),
    .read_s41             (stage_s41.read),
    .beyond_s41           (stage_s41.beyond),
    .route_nexthop_out_s42(route_nexthop_out_s42)
);
