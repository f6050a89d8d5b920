// Buddy allocator of one table bank, blocks of 1 to 64 words.
module uaru_buddy_alloc #(
    parameter int unsigned Depth = 1024,  // words, a power of two >= 128
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    output logic                             alloc_engine_ready,
    input  logic                             engine_alloc_req_valid,
    output logic                             alloc_engine_req_ready,
    input  logic [uaru_pkg::BlockOrderW-1:0] engine_alloc_req_order,
    input  logic                             engine_alloc_req_reserve,
    output logic                             alloc_engine_rsp_valid,
    output logic                             alloc_engine_rsp_ok,
    output logic [                AddrW-1:0] alloc_engine_rsp_addr,
    input  logic                             engine_alloc_free_valid,
    output logic                             alloc_engine_free_ready,
    input  logic [                AddrW-1:0] engine_alloc_free_addr,
    input  logic [uaru_pkg::BlockOrderW-1:0] engine_alloc_free_order,
    output logic [                     31:0] alloc_csr_free_words
);

  // ---------------------------------------------------------------------------
  // SIZES
  // ---------------------------------------------------------------------------
  // The bank is cut into super-blocks of the largest block size. One map word
  // per super-block holds a bit per table word, set while that word is handed
  // out or held as a reserve.
  localparam int unsigned NumOrder = 7;
  localparam int unsigned SuperWords = uaru_pkg::MaxBlockWords;
  localparam int unsigned OffsetW = $clog2(SuperWords);
  localparam int unsigned NumSuper = Depth / SuperWords;
  localparam int unsigned SuperW = (NumSuper > 1) ? $clog2(NumSuper) : 1;
  localparam int unsigned GroupSize = (NumSuper < 64) ? NumSuper : 64;
  localparam int unsigned NumGroup = NumSuper / GroupSize;
  localparam int unsigned GroupW = (NumGroup > 1) ? $clog2(NumGroup) : 1;
  localparam int unsigned InGroupW = (GroupSize > 1) ? $clog2(GroupSize) : 1;
  localparam int unsigned OrderW = uaru_pkg::BlockOrderW;

  // The reserves sit in super-blocks 0 and 1: order 6 fills super-block 0,
  // orders 5 down to 0 fill words 64 to 126, and word 127 starts out free.
  localparam int unsigned ReserveWords = 2 * SuperWords - 1;
  localparam logic [SuperWords-1:0] ReserveMap1 = {1'b0, {(SuperWords - 1) {1'b1}}};

  if (Depth < 2 * SuperWords || (Depth & (Depth - 1)) != 0) begin : g_bad_depth
    $error("uaru_buddy_alloc: Depth must be a power of two of at least 128");
  end

  function automatic logic [AddrW-1:0] reserve_base(input int unsigned order);
    if (order == NumOrder - 1) return '0;
    return AddrW'(2 * SuperWords - (2 << order));
  endfunction

  // Orders above 6 are refused by the engine side checks. Clamping the index
  // keeps every array select in range, which the formal flow needs.
  function automatic int unsigned order_slot(input logic [OrderW-1:0] order);
    return (int'(order) >= NumOrder) ? NumOrder - 1 : int'(order);
  endfunction

  typedef logic [SuperWords-1:0] map_word_t;
  typedef logic [NumOrder-1:0] order_flags_t;

  typedef enum logic [3:0] {
    ST_INIT,
    ST_IDLE,
    ST_ALLOC_PICK,
    ST_ALLOC_GROUP,
    ST_ALLOC_SUPER,
    ST_ALLOC_DATA,
    ST_ALLOC_WRITE,
    ST_FREE_READ,
    ST_FREE_DATA,
    ST_FREE_WRITE
  } state_e;

  // ---------------------------------------------------------------------------
  // MAP WORD HELPERS
  // ---------------------------------------------------------------------------
  // Aligned blocks of order j start at multiples of 2**j
  localparam map_word_t StartMask[NumOrder] = '{
      64'hFFFF_FFFF_FFFF_FFFF,
      64'h5555_5555_5555_5555,
      64'h1111_1111_1111_1111,
      64'h0101_0101_0101_0101,
      64'h0001_0001_0001_0001,
      64'h0000_0001_0000_0001,
      64'h0000_0000_0000_0001
  };

  // Free blocks whose buddy is not free, the blocks a buddy free list would
  // hold, flagged at their first word
  function automatic void maximal_free(input map_word_t word, output map_word_t maximal[NumOrder]);
    map_word_t clear[NumOrder];
    clear[0] = ~word;
    for (int j = 1; j < NumOrder; j++) begin
      clear[j] = clear[j-1] & (clear[j-1] >> (1 << (j - 1))) & StartMask[j];
    end
    for (int j = 0; j < NumOrder - 1; j++) begin
      maximal[j] = clear[j] & ~(clear[j+1] | (clear[j+1] << (1 << j)));
    end
    maximal[NumOrder-1] = clear[NumOrder-1];
  endfunction

  function automatic order_flags_t order_summary(input map_word_t word);
    map_word_t maximal[NumOrder];
    order_flags_t flags;
    maximal_free(word, maximal);
    for (int j = 0; j < NumOrder; j++) flags[j] = |maximal[j];
    return flags;
  endfunction

  function automatic map_word_t block_mask(input logic [OffsetW-1:0] offset,
                                           input logic [OrderW-1:0] order);
    map_word_t ones;
    ones = map_word_t'((65'd1 << (65'd1 << order)) - 65'd1);
    return ones << offset;
  endfunction

  // Index of the lowest set bit: isolate it, then encode the one-hot
  function automatic logic [OffsetW-1:0] lowest_index(input map_word_t bits);
    map_word_t lowest;
    logic [OffsetW-1:0] index;
    lowest = bits & (~bits + map_word_t'(1));
    for (int b = 0; b < OffsetW; b++) begin
      index[b] = 1'b0;
      for (int i = 0; i < SuperWords; i++) begin
        if (((i >> b) & 1) == 1) index[b] = index[b] | lowest[i];
      end
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  state_e state_q;
  logic [SuperW-1:0] init_super_q;
  logic [OrderW-1:0] order_q;  // requested order
  logic [OrderW-1:0] pick_order_q;  // order of the block that is split
  logic reserve_q;
  logic [GroupW-1:0] group_q;
  logic [SuperW-1:0] super_q;
  logic [OffsetW-1:0] offset_q;
  map_word_t word_q;

  logic [NumSuper-1:0] avail_q[NumOrder];  // super-block has a maximal free block
  logic [NumOrder-1:0] reserve_valid_q;
  logic [AddrW-1:0] reserve_addr_q[NumOrder];
  logic [31:0] free_words_q;

  logic rsp_valid_q;
  logic rsp_ok_q;
  logic [AddrW-1:0] rsp_addr_q;

  // map RAM port
  logic map_en;
  logic map_we;
  logic [SuperW-1:0] map_addr;
  map_word_t map_wdata;
  map_word_t map_rdata;

  // ---------------------------------------------------------------------------
  // HANDSHAKES
  // ---------------------------------------------------------------------------
  // Frees go first, so a released block never waits behind a run of allocations.
  logic alloc_accept;
  logic free_accept;

  assign alloc_engine_ready = (state_q != ST_INIT);
  assign alloc_engine_free_ready = (state_q == ST_IDLE);
  assign alloc_engine_req_ready = (state_q == ST_IDLE) && !engine_alloc_free_valid;
  assign free_accept = engine_alloc_free_valid && alloc_engine_free_ready;
  assign alloc_accept = engine_alloc_req_valid && alloc_engine_req_ready;

  assign alloc_engine_rsp_valid = rsp_valid_q;
  assign alloc_engine_rsp_ok = rsp_ok_q;
  assign alloc_engine_rsp_addr = rsp_addr_q;
  assign alloc_csr_free_words = free_words_q;

  // ---------------------------------------------------------------------------
  // SEARCH
  // ---------------------------------------------------------------------------
  order_flags_t                 pool_has;
  logic                         pool_found;
  logic         [   OrderW-1:0] pool_order;
  logic         [ NumGroup-1:0] group_has;
  logic         [GroupSize-1:0] group_avail;
  logic         [ InGroupW-1:0] in_group;
  logic         [   SuperW-1:0] super_pick;

  always_comb begin
    for (int j = 0; j < NumOrder; j++) pool_has[j] = |avail_q[j];
    pool_found = 1'b0;
    pool_order = '0;
    for (int j = NumOrder - 1; j >= 0; j--) begin
      if (pool_has[j] && OrderW'(j) >= order_q) begin
        pool_found = 1'b1;
        pool_order = OrderW'(j);
      end
    end
  end

  always_comb begin
    for (int g = 0; g < NumGroup; g++) begin
      group_has[g] = |avail_q[order_slot(pick_order_q)][g*GroupSize+:GroupSize];
    end
    group_avail =
        avail_q[order_slot(pick_order_q)][(NumGroup>1?int'(group_q) : 0)*GroupSize+:GroupSize];
    in_group = '0;
    for (int i = GroupSize - 1; i >= 0; i--) begin
      if (group_avail[i]) in_group = InGroupW'(i);
    end
    super_pick = (NumGroup > 1) ? SuperW'({group_q, in_group}) : SuperW'(in_group);
  end

  logic [GroupW-1:0] group_pick;
  always_comb begin
    group_pick = '0;
    for (int g = NumGroup - 1; g >= 0; g--) begin
      if (group_has[g]) group_pick = GroupW'(g);
    end
  end

  // Split the lowest maximal free block of the picked order
  map_word_t               data_maximal [NumOrder];
  logic      [OffsetW-1:0] split_offset;
  map_word_t               alloc_word;
  map_word_t               release_word;

  always_comb begin
    maximal_free(map_rdata, data_maximal);
    split_offset = lowest_index(data_maximal[order_slot(pick_order_q)]);
    alloc_word   = map_rdata | block_mask(split_offset, order_q);
    release_word = map_rdata & ~block_mask(offset_q, order_q);
  end

  order_flags_t write_summary;
  assign write_summary = order_summary(word_q);

  // ---------------------------------------------------------------------------
  // MAP RAM
  // ---------------------------------------------------------------------------
  always_comb begin
    map_en = 1'b0;
    map_we = 1'b0;
    map_addr = super_q;
    map_wdata = word_q;
    case (state_q)
      ST_INIT: begin
        map_en   = 1'b1;
        map_we   = 1'b1;
        map_addr = init_super_q;
        if (init_super_q == SuperW'(0)) map_wdata = '1;
        else if (init_super_q == SuperW'(1)) map_wdata = ReserveMap1;
        else map_wdata = '0;
      end
      ST_ALLOC_SUPER: begin
        map_en   = 1'b1;
        map_addr = super_pick;
      end
      ST_FREE_READ: map_en = 1'b1;
      ST_ALLOC_WRITE, ST_FREE_WRITE: begin
        map_en = 1'b1;
        map_we = 1'b1;
      end
      default: ;
    endcase
  end

  uaru_sram_1p #(
      .Depth(NumSuper),
      .Width(SuperWords)
  ) u_map (
      .clk  (clk),
      .en   (map_en),
      .we   (map_we),
      .addr (map_addr),
      .wdata(map_wdata),
      .rdata(map_rdata)
  );

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_INIT;
      init_super_q <= '0;
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= 1'b0;
      case (state_q)
        ST_INIT: begin
          init_super_q <= init_super_q + SuperW'(1);
          if (init_super_q == SuperW'(NumSuper - 1)) state_q <= ST_IDLE;
        end
        ST_IDLE: begin
          if (free_accept) begin
            if (reserve_valid_q[order_slot(engine_alloc_free_order)]) state_q <= ST_FREE_READ;
          end else if (alloc_accept) begin
            state_q <= ST_ALLOC_PICK;
          end
        end
        ST_ALLOC_PICK: begin
          if (pool_found) begin
            state_q <= ST_ALLOC_GROUP;
          end else begin
            state_q <= ST_IDLE;
            rsp_valid_q <= 1'b1;
          end
        end
        ST_ALLOC_GROUP: state_q <= ST_ALLOC_SUPER;
        ST_ALLOC_SUPER: state_q <= ST_ALLOC_DATA;
        ST_ALLOC_DATA: state_q <= ST_ALLOC_WRITE;
        ST_ALLOC_WRITE: begin
          state_q <= ST_IDLE;
          rsp_valid_q <= 1'b1;
        end
        ST_FREE_READ: state_q <= ST_FREE_DATA;
        ST_FREE_DATA: state_q <= ST_FREE_WRITE;
        ST_FREE_WRITE: state_q <= ST_IDLE;
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // REQUEST REGISTERS
  // ---------------------------------------------------------------------------
  logic capture;
  assign capture = (state_q == ST_IDLE) && (free_accept || alloc_accept);

  always_ff @(posedge clk) begin
    if (capture) begin
      order_q   <= free_accept ? engine_alloc_free_order : engine_alloc_req_order;
      reserve_q <= engine_alloc_req_reserve;
      super_q   <= SuperW'(engine_alloc_free_addr >> OffsetW);
      offset_q  <= OffsetW'(engine_alloc_free_addr);
    end
    if (state_q == ST_ALLOC_PICK) pick_order_q <= pool_order;
    if (state_q == ST_ALLOC_GROUP) group_q <= group_pick;
    if (state_q == ST_ALLOC_SUPER) super_q <= super_pick;
    if (state_q == ST_ALLOC_DATA) begin
      offset_q <= split_offset;
      word_q   <= alloc_word;
    end
    if (state_q == ST_FREE_DATA) word_q <= release_word;
  end

  // ---------------------------------------------------------------------------
  // RESPONSE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_ok_q   <= 1'b0;
      rsp_addr_q <= '0;
    end else if (state_q == ST_ALLOC_PICK && !pool_found) begin
      rsp_ok_q   <= reserve_q && reserve_valid_q[order_slot(order_q)];
      rsp_addr_q <= reserve_q ? reserve_addr_q[order_slot(order_q)] : '0;
    end else if (state_q == ST_ALLOC_WRITE) begin
      rsp_ok_q   <= 1'b1;
      rsp_addr_q <= AddrW'({super_q, offset_q});
    end
  end

  // ---------------------------------------------------------------------------
  // RESERVES
  // ---------------------------------------------------------------------------
  // A freed block of an order whose reserve is gone becomes the reserve, so
  // the map keeps it marked and no free words are counted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_valid_q <= '1;
      for (int j = 0; j < NumOrder; j++) reserve_addr_q[j] <= reserve_base(j);
    end else if (free_accept && !reserve_valid_q[order_slot(engine_alloc_free_order)]) begin
      reserve_valid_q[order_slot(engine_alloc_free_order)] <= 1'b1;
      reserve_addr_q[order_slot(engine_alloc_free_order)]  <= engine_alloc_free_addr;
    end else if (state_q == ST_ALLOC_PICK && !pool_found && reserve_q) begin
      reserve_valid_q[order_slot(order_q)] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // SUMMARY BITMAPS AND COUNT
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < NumOrder; j++) avail_q[j] <= '0;
      avail_q[NumOrder-1] <= ~NumSuper'(3);
      avail_q[0][1] <= 1'b1;
      free_words_q <= 32'(Depth - ReserveWords);
    end else if (state_q == ST_ALLOC_WRITE || state_q == ST_FREE_WRITE) begin
      for (int j = 0; j < NumOrder; j++) avail_q[j][super_q] <= write_summary[j];
      if (state_q == ST_ALLOC_WRITE) free_words_q <= free_words_q - (32'd1 << order_q);
      else free_words_q <= free_words_q + (32'd1 << order_q);
    end
  end

endmodule
