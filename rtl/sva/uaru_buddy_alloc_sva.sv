// Ownership, tiling and latency checks of the buddy allocator.
/* verilator lint_off SYNCASYNCNET */
module uaru_buddy_alloc_sva #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned MaxOrder = 6,
    localparam int unsigned AddrW = $clog2(Depth),
    localparam int unsigned NumOrder = MaxOrder + 1,
    localparam int unsigned OrderW = uaru_pkg::BlockOrderW,
    localparam int unsigned SuperWords = 2 ** MaxOrder,
    localparam int unsigned NumSuper = Depth / SuperWords,
    localparam int unsigned SuperW = (NumSuper > 1) ? $clog2(NumSuper) : 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  alloc_engine_ready,
    input logic                  engine_alloc_req_valid,
    input logic                  alloc_engine_req_ready,
    input logic [    OrderW-1:0] engine_alloc_req_order,
    input logic                  engine_alloc_req_reserve,
    input logic                  alloc_engine_rsp_valid,
    input logic                  alloc_engine_rsp_ok,
    input logic [     AddrW-1:0] alloc_engine_rsp_addr,
    input logic                  engine_alloc_free_valid,
    input logic                  alloc_engine_free_ready,
    input logic [     AddrW-1:0] engine_alloc_free_addr,
    input logic [    OrderW-1:0] engine_alloc_free_order,
    input logic [          31:0] alloc_csr_free_words,
    input logic                  map_en,
    input logic                  map_we,
    input logic [    SuperW-1:0] map_addr,
    input logic [SuperWords-1:0] map_wdata,
    input logic [  NumSuper-1:0] avail_q                 [NumOrder],
    input logic [  NumOrder-1:0] reserve_valid_q,
    input logic [     AddrW-1:0] reserve_addr_q          [NumOrder]
);

  localparam int unsigned AllocCycles = 8;  // acceptance to response
  localparam int unsigned BusyCycles = 8;  // longest run with the ports closed after init
  localparam int unsigned RefillCycles = 10;  // idle to idle for one refill
  localparam int unsigned RefillBound = NumOrder * RefillCycles;
  localparam int unsigned ShadowLimit = 4096;

  function automatic int unsigned order_slot(input logic [OrderW-1:0] order);
    return (int'(order) >= NumOrder) ? NumOrder - 1 : int'(order);
  endfunction

  function automatic logic aligned(input logic [AddrW-1:0] addr, input logic [OrderW-1:0] order);
    return ((int'(addr) & ((1 << order) - 1)) == 0);
  endfunction

  // ---------------------------------------------------------------------------
  // REQUEST TRACKING
  // ---------------------------------------------------------------------------
  logic                alloc_busy_q;
  logic [  OrderW-1:0] alloc_order_q;
  logic                alloc_reserve_q;
  logic                pool_had_q;  // a free block of the order was there at acceptance
  logic [         3:0] alloc_wait_q;
  logic [         3:0] busy_q;
  logic [  SuperW+1:0] init_cycles_q;
  logic                req_wait_q;
  logic [  OrderW-1:0] req_order_prev_q;
  logic                req_reserve_prev_q;
  logic                free_wait_q;
  logic [   AddrW-1:0] free_addr_prev_q;
  logic [  OrderW-1:0] free_order_prev_q;

  logic                alloc_accept;
  logic                free_accept;
  logic                idle;
  logic                rsp_taken;
  logic                rsp_short;  // answered from the pick state: reserve or failure
  logic [NumOrder-1:0] pool_has;

  assign alloc_accept = engine_alloc_req_valid && alloc_engine_req_ready;
  assign free_accept = engine_alloc_free_valid && alloc_engine_free_ready;
  assign idle = alloc_engine_free_ready;
  assign rsp_taken = alloc_engine_rsp_valid && alloc_engine_rsp_ok;
  assign rsp_short = (alloc_wait_q == 4'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_busy_q <= 1'b0;
      alloc_wait_q <= '0;
      busy_q <= '0;
      init_cycles_q <= '0;
      req_wait_q <= 1'b0;
      free_wait_q <= 1'b0;
    end else begin
      if (alloc_accept) alloc_busy_q <= 1'b1;
      else if (alloc_engine_rsp_valid) alloc_busy_q <= 1'b0;
      if (alloc_accept || alloc_engine_rsp_valid) alloc_wait_q <= '0;
      else if (alloc_busy_q) alloc_wait_q <= alloc_wait_q + 4'd1;
      if (alloc_engine_ready && !idle) busy_q <= busy_q + 4'd1;
      else busy_q <= '0;
      if (!alloc_engine_ready) init_cycles_q <= init_cycles_q + 1'b1;
      req_wait_q  <= engine_alloc_req_valid && !alloc_engine_req_ready;
      free_wait_q <= engine_alloc_free_valid && !alloc_engine_free_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_accept) begin
      alloc_order_q <= engine_alloc_req_order;
      alloc_reserve_q <= engine_alloc_req_reserve;
      pool_had_q <= pool_has[order_slot(engine_alloc_req_order)];
    end
    if (engine_alloc_req_valid) begin
      req_order_prev_q   <= engine_alloc_req_order;
      req_reserve_prev_q <= engine_alloc_req_reserve;
    end
    if (engine_alloc_free_valid) begin
      free_addr_prev_q  <= engine_alloc_free_addr;
      free_order_prev_q <= engine_alloc_free_order;
    end
  end

  // Clear aligned blocks of every order in one map row, flagged at the block's
  // first word
  function automatic logic [SuperWords-1:0] start_mask(input int unsigned order);
    logic [SuperWords-1:0] mask;
    for (int i = 0; i < SuperWords; i++) mask[i] = (i % (1 << order)) == 0;
    return mask;
  endfunction

  function automatic void row_clear(input logic [SuperWords-1:0] row,
                                    output logic [SuperWords-1:0] clear[NumOrder]);
    clear[0] = ~row;
    for (int j = 1; j < NumOrder; j++) begin
      clear[j] = clear[j-1] & (clear[j-1] >> (1 << (j - 1))) & start_mask(j);
    end
  endfunction

  function automatic logic row_summary_ok(input logic [SuperWords-1:0] row,
                                          input logic [NumOrder-1:0] summary);
    logic [SuperWords-1:0] clear[NumOrder];
    logic [SuperWords-1:0] maximal;
    logic ok;
    row_clear(row, clear);
    ok = 1'b1;
    for (int j = 0; j < NumOrder; j++) begin
      if (j == NumOrder - 1) maximal = clear[j];
      else maximal = clear[j] & ~(clear[j+1] | (clear[j+1] << (1 << j)));
      if (summary[j] != (maximal != '0)) ok = 1'b0;
    end
    return ok;
  endfunction

  // ---------------------------------------------------------------------------
  // SHADOW OWNERSHIP
  // ---------------------------------------------------------------------------
  // Banks up to ShadowLimit words keep a shadow of every word and every map
  // row. Larger banks follow one word and its map row, because a shadow of a
  // full-size bank costs too much simulation time. A formal run at that size
  // chooses the word freely and holds it, which proves the same checks for
  // every word.
  logic double_grant;  // a handed-out word was already out
  logic tile_ok;  // map bits equal handed-out words plus reserves
  logic reserve_clash;  // reserves meet each other or a handed-out word
  logic summary_ok;
  logic count_ok;
  logic free_unowned;  // the engine returns a word it does not hold

  localparam bit Watch = (Depth > ShadowLimit);

  if (Watch) begin : g_watch
    localparam int unsigned OffsetW = $clog2(SuperWords);

    // The formal runs start the watched word at any value and hold it.
    // Simulation watches a fixed word in the upper half of the bank.
    logic [AddrW-1:0] watch;
`ifdef FORMAL
    always_ff @(posedge clk) watch <= watch;
`else
    assign watch = AddrW'(Depth / 2 + 77);
`endif

    logic                  watch_owned_q;
    logic [SuperWords-1:0] watch_row_q;
    logic                  rsp_cover;
    logic                  free_cover;
    logic [  NumOrder-1:0] reserve_cover;
    logic [  NumOrder-1:0] watch_summary;

    function automatic logic covers(input logic [AddrW-1:0] addr, input logic [OrderW-1:0] order,
                                    input logic [AddrW-1:0] word);
      return (word >> order) == (addr >> order);
    endfunction

    assign rsp_cover  = rsp_taken && covers(alloc_engine_rsp_addr, alloc_order_q, watch);
    assign free_cover = covers(engine_alloc_free_addr, engine_alloc_free_order, watch);

    always_comb begin
      for (int j = 0; j < NumOrder; j++) begin
        reserve_cover[j] = reserve_valid_q[j] && covers(reserve_addr_q[j], OrderW'(j), watch);
        watch_summary[j] = avail_q[j][SuperW'(watch>>OffsetW)];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) watch_owned_q <= 1'b0;
      else watch_owned_q <= (watch_owned_q || rsp_cover) && !(free_accept && free_cover);
    end

    always_ff @(posedge clk) begin
      if (map_en && map_we && map_addr == SuperW'(watch >> OffsetW)) watch_row_q <= map_wdata;
    end

    always_comb begin
      logic [SuperWords-1:0] clear[NumOrder];
      row_clear(watch_row_q, clear);
      for (int j = 0; j < NumOrder; j++) pool_has[j] = (clear[j] != '0);
    end

    assign double_grant = rsp_cover && watch_owned_q;
    assign tile_ok = watch_row_q[watch[OffsetW-1:0]] == (watch_owned_q || rsp_cover ||
        (reserve_cover != '0));
    assign reserve_clash = ($countones(
        reserve_cover
    ) > 1) || ((reserve_cover != '0) && watch_owned_q);
    assign summary_ok = row_summary_ok(watch_row_q, watch_summary);
    // The exact count needs the whole bank. The formal runs hold the engine to
    // its rules only at the watched word, so they check no count at all.
`ifdef FORMAL
    assign count_ok = 1'b1;
`else
    assign count_ok = alloc_csr_free_words < 32'(Depth);
`endif
    assign free_unowned = engine_alloc_free_valid && free_cover && !(watch_owned_q || rsp_cover);
  end else begin : g_shadow
    typedef logic [Depth-1:0] bank_bits_t;

    function automatic bank_bits_t block_bits(input logic [AddrW-1:0] addr,
                                              input logic [OrderW-1:0] order);
      logic [SuperWords:0] ones;
      ones = ((SuperWords + 1)'(1) << ((SuperWords + 1)'(1) << order)) - 1'b1;
      return bank_bits_t'(ones) << addr;
    endfunction

    bank_bits_t owned_q;  // handed out and not yet returned
    bank_bits_t shadow_map_q;  // copy of every map RAM write
    bank_bits_t rsp_owned;  // handed out this cycle, owned from the next
    bank_bits_t free_bits;
    bank_bits_t reserve_bits;
    logic       reserve_overlap;
    logic       rows_ok;

    assign rsp_owned = rsp_taken ? block_bits(alloc_engine_rsp_addr, alloc_order_q) : '0;
    assign free_bits = block_bits(engine_alloc_free_addr, engine_alloc_free_order);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) owned_q <= '0;
      else owned_q <= (owned_q | rsp_owned) & ~(free_accept ? free_bits : '0);
    end

    always_ff @(posedge clk) begin
      if (map_en && map_we) shadow_map_q[int'(map_addr)*SuperWords+:SuperWords] <= map_wdata;
    end

    always_comb begin
      reserve_bits = '0;
      reserve_overlap = 1'b0;
      for (int j = 0; j < NumOrder; j++) begin
        if (reserve_valid_q[j]) begin
          if ((reserve_bits & block_bits(reserve_addr_q[j], OrderW'(j))) != '0)
            reserve_overlap = 1'b1;
          reserve_bits = reserve_bits | block_bits(reserve_addr_q[j], OrderW'(j));
        end
      end
    end

    always_comb begin
      logic [SuperWords-1:0] clear[NumOrder];
      logic [NumOrder-1:0] summary;
      pool_has = '0;
      rows_ok  = 1'b1;
      for (int s = 0; s < NumSuper; s++) begin
        row_clear(shadow_map_q[s*SuperWords+:SuperWords], clear);
        for (int j = 0; j < NumOrder; j++) begin
          if (clear[j] != '0) pool_has[j] = 1'b1;
          summary[j] = avail_q[j][s];
        end
        if (!row_summary_ok(shadow_map_q[s*SuperWords+:SuperWords], summary)) rows_ok = 1'b0;
      end
    end

    assign double_grant = (owned_q & rsp_owned) != '0;
    assign tile_ok = shadow_map_q == (owned_q | reserve_bits | rsp_owned);
    assign reserve_clash = reserve_overlap || ((reserve_bits & owned_q) != '0);
    assign summary_ok = rows_ok;
    assign count_ok = alloc_csr_free_words == 32'($countones(~shadow_map_q));
    assign free_unowned = engine_alloc_free_valid && ((owned_q | rsp_owned) & free_bits) != free_bits;

    // the pool path only when the pool had a block
    assert property (@(posedge clk) disable iff (!rst_n) !(rsp_taken && !rsp_short && !pool_had_q));
  end

  // ---------------------------------------------------------------------------
  // OWNERSHIP AND TILING
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) !double_grant);

  assert property (@(posedge clk) disable iff (!rst_n) !(rsp_taken && !aligned(
      alloc_engine_rsp_addr, alloc_order_q
  )));

  assert property (@(posedge clk) disable iff (!rst_n) !(alloc_engine_ready && idle) || tile_ok);

  assert property (@(posedge clk) disable iff (!rst_n) !(alloc_engine_ready && reserve_clash));

  assert property (@(posedge clk) disable iff (!rst_n)
      !(alloc_engine_ready && reserve_valid_q[order_slot(
      alloc_order_q
  )] && !aligned(
      reserve_addr_q[order_slot(alloc_order_q)], alloc_order_q
  )));

  assert property (@(posedge clk) disable iff (!rst_n) !(alloc_engine_ready && idle) || summary_ok);

  assert property (@(posedge clk) disable iff (!rst_n) !(alloc_engine_ready && idle) || count_ok);

  // ---------------------------------------------------------------------------
  // OUT OF MEMORY AND RESERVES
  // ---------------------------------------------------------------------------
  // A failure means no free block of that order or larger, and no reserve the request may take.
  assert property (@(posedge clk) disable iff (!rst_n)
      !(alloc_engine_rsp_valid && !alloc_engine_rsp_ok &&
        (pool_had_q || (alloc_reserve_q && reserve_valid_q[order_slot(
      alloc_order_q
  )]))));

  // A reserve goes only to a reserve request that the pool cannot serve.
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rsp_taken && rsp_short && (pool_had_q || !alloc_reserve_q)));

  // ---------------------------------------------------------------------------
  // PROGRESS
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) alloc_wait_q < 4'(AllocCycles));

  assert property (@(posedge clk) disable iff (!rst_n) busy_q <= 4'(BusyCycles));

  assert property (@(posedge clk) disable iff (!rst_n) !(alloc_engine_rsp_valid && !alloc_busy_q));

  assert property (@(posedge clk) disable iff (!rst_n) int'(init_cycles_q) <= NumSuper);

  // ---------------------------------------------------------------------------
  // RESERVE REFILL
  // ---------------------------------------------------------------------------
  // A missing reserve is refillable while some maximal free block of its order
  // or larger is in the pool. The summary bitmaps are checked against the map
  // above, so they stand for the pool here.
  logic [NumOrder-1:0] pool_large;
  logic [NumOrder-1:0] refillable;

  always_comb begin
    logic any;
    any = 1'b0;
    for (int j = NumOrder - 1; j >= 0; j--) begin
      any = any || (avail_q[j] != '0);
      pool_large[j] = any;
    end
  end

  assign refillable = pool_large & ~reserve_valid_q;

  // No allocation request is taken while a reserve could be refilled
  assert property (@(posedge clk) disable iff (!rst_n) !(alloc_accept && (refillable != '0)));

  // Every refillable reserve is back within the bound, counted from the last
  // free, which goes first
  for (genvar j = 0; j < NumOrder; j++) begin : g_refill
    logic [7:0] refill_wait_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) refill_wait_q <= '0;
      else if (!refillable[j] || free_accept || !alloc_engine_ready) refill_wait_q <= '0;
      else if (refill_wait_q != '1) refill_wait_q <= refill_wait_q + 1'b1;
    end

    assert property (@(posedge clk) disable iff (!rst_n) int'(refill_wait_q) <= RefillBound);
  end

  // ---------------------------------------------------------------------------
  // ENGINE SIDE
  // ---------------------------------------------------------------------------
  // Assumed by the formal runs, checked in simulation.
  logic env_req_stable;
  logic env_free_stable;
  logic env_req_order;
  logic env_free_block;

  assign env_req_stable = !(req_wait_q && !(engine_alloc_req_valid &&
      engine_alloc_req_order == req_order_prev_q && engine_alloc_req_reserve == req_reserve_prev_q));
  assign env_free_stable = !(free_wait_q && !(engine_alloc_free_valid &&
      engine_alloc_free_addr == free_addr_prev_q && engine_alloc_free_order == free_order_prev_q));
  assign env_req_order = !(engine_alloc_req_valid && int'(engine_alloc_req_order) >= NumOrder);
  assign env_free_block = !(engine_alloc_free_valid && (int'(engine_alloc_free_order) >= NumOrder ||
      !aligned(
      engine_alloc_free_addr, engine_alloc_free_order
  ) || free_unowned));

`ifdef FORMAL
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb if (first) assume (!rst_n);

  assume property (@(posedge clk) disable iff (!rst_n) env_req_stable);
  assume property (@(posedge clk) disable iff (!rst_n) env_free_stable);
  assume property (@(posedge clk) disable iff (!rst_n) env_req_order);
  assume property (@(posedge clk) disable iff (!rst_n) env_free_block);
`else
  assert property (@(posedge clk) disable iff (!rst_n) env_req_stable);
  assert property (@(posedge clk) disable iff (!rst_n) env_free_stable);
  assert property (@(posedge clk) disable iff (!rst_n) env_req_order);
  assert property (@(posedge clk) disable iff (!rst_n) env_free_block);
`endif

endmodule

bind uaru_buddy_alloc uaru_buddy_alloc_sva #(
    .Depth   (Depth),
    .MaxOrder(MaxOrder)
) u_uaru_buddy_alloc_sva (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .alloc_engine_ready      (alloc_engine_ready),
    .engine_alloc_req_valid  (engine_alloc_req_valid),
    .alloc_engine_req_ready  (alloc_engine_req_ready),
    .engine_alloc_req_order  (engine_alloc_req_order),
    .engine_alloc_req_reserve(engine_alloc_req_reserve),
    .alloc_engine_rsp_valid  (alloc_engine_rsp_valid),
    .alloc_engine_rsp_ok     (alloc_engine_rsp_ok),
    .alloc_engine_rsp_addr   (alloc_engine_rsp_addr),
    .engine_alloc_free_valid (engine_alloc_free_valid),
    .alloc_engine_free_ready (alloc_engine_free_ready),
    .engine_alloc_free_addr  (engine_alloc_free_addr),
    .engine_alloc_free_order (engine_alloc_free_order),
    .alloc_csr_free_words    (alloc_csr_free_words),
    .map_en                  (map_en),
    .map_we                  (map_we),
    .map_addr                (map_addr),
    .map_wdata               (map_wdata),
    .avail_q                 (avail_q),
    .reserve_valid_q         (reserve_valid_q),
    .reserve_addr_q          (reserve_addr_q)
);
