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
    input  trie_walk_t                     trie_result_walk_s37,
    input  logic                           host_result_valid_s39,
    input  table_match_t                   host_result_match_s39,
    input  logic                           lp_result_valid_s39,
    input  table_match_t                   lp_result_match_s39,
    output slot_t                          result_ram_slot_s38,    // slot_sm1 of the result memory
    output logic                           result_ram_rd_en_s38,
    output logic         [ResultAddrW-1:0] result_ram_addr_s38,
    input  logic         [ResultWordW-1:0] ram_result_data_s41,
    input  logic                           ram_result_err_s41,
    output logic                           result_ecc_drop_s41,    // the word read was not used
    output route_out_t                     route_nexthop_out_s42
);

  localparam int unsigned StageResolve = StageTrieOut;  // 38, the memory's address stage
  localparam int unsigned StageData = StageRouteResult + MemReadCycles;  // 41
  localparam int unsigned StageOut = StageData + 1;  // 42

  if (StageResolve + 1 != StageRouteResult || StageOut != StageRouteOut) begin : g_bad_stage
    $error("uaru_route_result stages do not match the package");
  end

  typedef struct packed {
    lookup_key_t  key;
    logic         read;
    logic         beyond;       // the result word lies beyond the memory
    logic         error;
    trie_best_t   best;
    table_match_t host;
    table_match_t long_prefix;
  } route_stage_t;

  // The last level has no child, so its child fields go unread
  /* verilator lint_off UNUSEDSIGNAL */
  trie_walk_t   walk_s38;
  /* verilator lint_on UNUSEDSIGNAL */
  route_stage_t stage_next_s38;
  route_stage_t stage_s39;
  route_stage_t stage_next_s39;
  route_stage_t stage_s40;
  route_stage_t stage_s41;
  route_out_t   route_next_s41;
  route_out_t   route_s42;
  logic         valid_s37;
  logic         valid_s38;
  logic         valid_s39;
  logic         valid_s40;
  logic         valid_s41;
  logic         valid_s42;

  // ---------------------------------------------------------------------------
  // STAGE REGISTERS
  // ---------------------------------------------------------------------------
  assign valid_s37 = trie_result_walk_s37.key.slot.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s38 <= 1'b0;
      valid_s39 <= 1'b0;
      valid_s40 <= 1'b0;
      valid_s41 <= 1'b0;
      valid_s42 <= 1'b0;
    end else begin
      if (valid_s37 || valid_s38) valid_s38 <= valid_s37;
      if (valid_s38 || valid_s39) valid_s39 <= valid_s38;
      if (valid_s39 || valid_s40) valid_s40 <= valid_s39;
      if (valid_s40 || valid_s41) valid_s41 <= valid_s40;
      if (valid_s41 || valid_s42) valid_s42 <= valid_s41;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s37) walk_s38 <= trie_result_walk_s37;
  end

  always_ff @(posedge clk) begin
    if (valid_s38) stage_s39 <= stage_next_s38;
  end

  // HOST AND LONG-PREFIX MATCHES
  always_comb begin
    stage_next_s39 = stage_s39;
    stage_next_s39.host = host_result_valid_s39 ? host_result_match_s39 : '0;
    stage_next_s39.long_prefix = lp_result_valid_s39 ? lp_result_match_s39 : '0;
  end

  always_ff @(posedge clk) begin
    if (valid_s39) stage_s40 <= stage_next_s39;
  end

  always_ff @(posedge clk) begin
    if (valid_s40) stage_s41 <= stage_s40;
  end

  always_ff @(posedge clk) begin
    if (valid_s41) route_s42 <= route_next_s41;
  end

  always_comb begin
    route_nexthop_out_s42 = route_s42;
    route_nexthop_out_s42.slot.valid = valid_s42;
  end

  // ---------------------------------------------------------------------------
  // RESOLVE AND RESULT ADDRESS
  // ---------------------------------------------------------------------------
  // The last level's match is resolved and its word address added here, one
  // stage before the access, so the result bank's pin registers load a
  // finished address.
  always_comb begin
    stage_next_s38.key = walk_s38.key;
    stage_next_s38.error = walk_s38.error;
    stage_next_s38.best = trie_resolve(walk_s38.pending, walk_s38.best);
    stage_next_s38.host = '0;
    stage_next_s38.long_prefix = '0;

    // The host and long-prefix matches arrive in the access stage, after the
    // address is taken, so every trie match reads its result word.
    stage_next_s38.read = walk_s38.key.slot.key && !walk_s38.error
        && stage_next_s38.best.valid && (stage_next_s38.best.source == SRC_TRIE);

    // Kept off the read enable, which already waits on the add. The word read
    // at the truncated address is discarded with its error at stage 41.
    stage_next_s38.beyond = 32'(stage_next_s38.best.entry[ResultEntryW-1:LaneW]) >= ResultDepth;
  end

  always_comb begin
    result_ram_slot_s38 = walk_s38.key.slot;
    result_ram_slot_s38.valid = valid_s38;
  end

  assign result_ram_rd_en_s38 = valid_s38 && stage_next_s38.read;
  assign result_ram_addr_s38  = ResultAddrW'(stage_next_s38.best.entry[ResultEntryW-1:LaneW]);

  // ---------------------------------------------------------------------------
  // SOURCE SELECT
  // ---------------------------------------------------------------------------
  // Host table, then long prefix, then trie or /0. A long-prefix entry that is
  // uncorrectable only matters to a key without a host route.
  route_res_t lane_result_s41;
  logic       table_decides_s41;

  // A word read for a key that the host or long-prefix table decides is
  // dropped together with its error report, so the error log sees only the
  // result words that a route was taken from.
  assign table_decides_s41 = stage_s41.host.error || stage_s41.host.hit
      || stage_s41.long_prefix.error || stage_s41.long_prefix.hit;
  assign result_ecc_drop_s41 = valid_s41 && stage_s41.read
      && (table_decides_s41 || stage_s41.beyond);

  assign lane_result_s41 = route_res_t'(
      ram_result_data_s41[RouteResW*stage_s41.best.entry[LaneW-1:0]+:RouteResW]);

  always_comb begin
    route_next_s41.slot = stage_s41.key.slot;
    route_next_s41.tag = stage_s41.key.tag;
    route_next_s41.family = stage_s41.key.family;
    route_next_s41.flow_hash = stage_s41.key.flow_hash;
    route_next_s41.pkt_len = stage_s41.key.pkt_len;
    route_next_s41.route_enable = stage_s41.key.route_enable;
    route_next_s41.lookup_error = stage_s41.error
        || (stage_s41.read && !table_decides_s41 && (ram_result_err_s41 || stage_s41.beyond))
        || stage_s41.host.error || (stage_s41.long_prefix.error && !stage_s41.host.hit);
    route_next_s41.hit = 1'b0;
    route_next_s41.source = SRC_NONE;
    route_next_s41.result = '0;
    route_next_s41.match_len = '0;
    if (route_next_s41.lookup_error) begin
      route_next_s41.source = SRC_NONE;
    end else if (stage_s41.host.hit) begin
      route_next_s41.hit = 1'b1;
      route_next_s41.source = SRC_HOST;
      route_next_s41.match_len = stage_s41.host.length;
      route_next_s41.result = stage_s41.host.result;
    end else if (stage_s41.long_prefix.hit) begin
      route_next_s41.hit = 1'b1;
      route_next_s41.source = SRC_LONG_PREFIX;
      route_next_s41.match_len = stage_s41.long_prefix.length;
      route_next_s41.result = stage_s41.long_prefix.result;
    end else if (stage_s41.best.valid) begin
      route_next_s41.hit = 1'b1;
      route_next_s41.source = stage_s41.best.source;
      route_next_s41.match_len = stage_s41.best.length;
      route_next_s41.result = (stage_s41.best.source == SRC_TRIE) ? lane_result_s41
          : stage_s41.best.default_result;
    end
  end

endmodule
