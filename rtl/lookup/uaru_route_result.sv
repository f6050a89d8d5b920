// Route result read after the last trie level, and route source select.
module uaru_route_result
  import uaru_pkg::*;
  import uaru_trie_pkg::*;
#(
    localparam int unsigned LaneW = $clog2(ResultsPerWord),
    localparam int unsigned ResultAddrW = (ResultDepth > 1) ? $clog2(ResultDepth) : 1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // The last level has no child, so its child fields go unread
    /* verilator lint_off UNUSEDSIGNAL */
    input  trie_walk_t                     trie_result_walk_s37,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           host_result_valid_s37,
    input  table_match_t                   host_result_match_s37,
    input  logic                           lp_result_valid_s37,
    input  table_match_t                   lp_result_match_s37,
    output logic                           result_ram_rd_en_s37,
    output logic         [ResultAddrW-1:0] result_ram_addr_s37,
    input  logic         [ResultWordW-1:0] ram_result_data_s39,
    input  logic                           ram_result_err_s39,
    output route_out_t                     route_nexthop_out_s40
);

  typedef struct packed {
    lookup_key_t  key;
    logic         read;
    logic         error;
    trie_best_t   best;
    table_match_t host;
    table_match_t long_prefix;
  } route_stage_t;

  route_stage_t stage_next_s37;
  route_stage_t stage_s38;
  route_stage_t stage_s39;
  route_out_t   route_next_s39;
  route_out_t   route_s40;
  logic         valid_s37;
  logic         valid_s38;
  logic         valid_s39;
  logic         valid_s40;

  // ---------------------------------------------------------------------------
  // RESULT READ
  // ---------------------------------------------------------------------------
  assign valid_s37 = trie_result_walk_s37.key.slot.valid;

  always_comb begin
    stage_next_s37.key = trie_result_walk_s37.key;
    stage_next_s37.error = trie_result_walk_s37.error;
    stage_next_s37.best = trie_resolve(trie_result_walk_s37.pending, trie_result_walk_s37.best);
    stage_next_s37.host = host_result_valid_s37 ? host_result_match_s37 : '0;
    stage_next_s37.long_prefix = lp_result_valid_s37 ? lp_result_match_s37 : '0;

    // The result word is read only when the trie decides the route
    stage_next_s37.read = trie_result_walk_s37.key.slot.key && !trie_result_walk_s37.error
        && stage_next_s37.best.valid && (stage_next_s37.best.source == SRC_TRIE)
        && !stage_next_s37.host.error && !stage_next_s37.host.hit
        && !stage_next_s37.long_prefix.error && !stage_next_s37.long_prefix.hit;
  end

  assign result_ram_rd_en_s37 = valid_s37 && stage_next_s37.read;
  assign result_ram_addr_s37  = ResultAddrW'(stage_next_s37.best.entry[ResultEntryW-1:LaneW]);

  // ---------------------------------------------------------------------------
  // STAGE REGISTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s38 <= 1'b0;
      valid_s39 <= 1'b0;
      valid_s40 <= 1'b0;
    end else begin
      if (valid_s37 || valid_s38) valid_s38 <= valid_s37;
      if (valid_s38 || valid_s39) valid_s39 <= valid_s38;
      if (valid_s39 || valid_s40) valid_s40 <= valid_s39;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s37) stage_s38 <= stage_next_s37;
  end

  always_ff @(posedge clk) begin
    if (valid_s38) stage_s39 <= stage_s38;
  end

  always_ff @(posedge clk) begin
    if (valid_s39) route_s40 <= route_next_s39;
  end

  always_comb begin
    route_nexthop_out_s40 = route_s40;
    route_nexthop_out_s40.slot.valid = valid_s40;
  end

  // ---------------------------------------------------------------------------
  // SOURCE SELECT
  // ---------------------------------------------------------------------------
  // Host table, then long prefix, then trie or /0. A long-prefix entry that is
  // uncorrectable only matters to a key without a host route.
  route_res_t lane_result_s39;

  assign lane_result_s39 = route_res_t'(
      ram_result_data_s39[RouteResW*stage_s39.best.entry[LaneW-1:0]+:RouteResW]);

  always_comb begin
    route_next_s39.slot = stage_s39.key.slot;
    route_next_s39.tag = stage_s39.key.tag;
    route_next_s39.family = stage_s39.key.family;
    route_next_s39.flow_hash = stage_s39.key.flow_hash;
    route_next_s39.pkt_len = stage_s39.key.pkt_len;
    route_next_s39.route_enable = stage_s39.key.route_enable;
    route_next_s39.lookup_error = stage_s39.error || (stage_s39.read && ram_result_err_s39)
        || stage_s39.host.error || (stage_s39.long_prefix.error && !stage_s39.host.hit);
    route_next_s39.hit = 1'b0;
    route_next_s39.source = SRC_NONE;
    route_next_s39.result = '0;
    route_next_s39.match_len = '0;
    if (route_next_s39.lookup_error) begin
      route_next_s39.source = SRC_NONE;
    end else if (stage_s39.host.hit) begin
      route_next_s39.hit = 1'b1;
      route_next_s39.source = SRC_HOST;
      route_next_s39.match_len = stage_s39.host.length;
      route_next_s39.result = stage_s39.host.result;
    end else if (stage_s39.long_prefix.hit) begin
      route_next_s39.hit = 1'b1;
      route_next_s39.source = SRC_LONG_PREFIX;
      route_next_s39.match_len = stage_s39.long_prefix.length;
      route_next_s39.result = stage_s39.long_prefix.result;
    end else if (stage_s39.best.valid) begin
      route_next_s39.hit = 1'b1;
      route_next_s39.source = stage_s39.best.source;
      route_next_s39.match_len = stage_s39.best.length;
      route_next_s39.result = (stage_s39.best.source == SRC_TRIE) ? lane_result_s39
          : stage_s39.best.default_result;
    end
  end

endmodule
