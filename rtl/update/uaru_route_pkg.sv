// Types and helpers shared by the route update engine modules.
package uaru_route_pkg;

  import uaru_pkg::*;

  // ---------------------------------------------------------------------------
  // ALLOCATOR BANKS
  // ---------------------------------------------------------------------------
  localparam int unsigned BankW = 4;
  localparam int unsigned NumTrieBank = NumTrieLevel - 1;  // levels 2 to 11
  localparam logic [BankW-1:0] BankResult = BankW'(NumTrieBank);
  localparam int unsigned BlockAddrW = 17;
  localparam int unsigned WordCountW = 7;  // 0 to 64 words
  localparam int unsigned LevelW = 4;
  localparam int unsigned TrieMaxLength = Stride * NumTrieLevel - 2;  // IPv6 /64
  localparam int unsigned RankW = 7;
  localparam int unsigned MaxBlockList = NumTrieLevel;  // blocks taken or detached by one command
  localparam int unsigned ListIndexW = 4;
  localparam int unsigned ReclaimDepth = 64;
  localparam int unsigned CopyFifoDepth = 4;
  localparam int unsigned CopyCreditW = $clog2(CopyFifoDepth) + 1;

  typedef struct packed {
    logic [BankW-1:0]       bank;
    logic [BlockAddrW-1:0]  addr;
    logic [BlockOrderW-1:0] order;
  } block_t;

  // Copy of a child or result block into a fresh block with one item added
  // or removed
  typedef struct packed {
    logic                  insert;     // 0 removes the item at rank
    logic                  result;     // result words, else node words
    mem_id_e               mem;
    logic [BlockAddrW-1:0] src_base;
    logic [WordCountW-1:0] src_words;
    logic [BlockAddrW-1:0] dst_base;
    logic [WordCountW-1:0] dst_words;
    logic [RankW-1:0]      rank;
    logic [RankW-1:0]      count;      // entries in the new result block
    logic [TrieNodeW-1:0]  item;       // new node word, or route result in the low bits
  } copy_cmd_t;

  // Steps of a trie route command
  typedef enum logic [4:0] {
    CTRL_IDLE,
    CTRL_CHECK,
    CTRL_WALK,
    CTRL_DECIDE,
    CTRL_DEFAULT,
    CTRL_LOAD,
    CTRL_COUNT,
    CTRL_PLAN,
    CTRL_ALLOC,
    CTRL_FREE,
    CTRL_REFILL,
    CTRL_PATCH,
    CTRL_FRESH,
    CTRL_COPY,
    CTRL_COPY_WAIT,
    CTRL_MOD_READ,
    CTRL_MOD_WAIT,
    CTRL_COMMIT,
    CTRL_COMMIT_WAIT,
    CTRL_SEQ_WAIT,
    CTRL_RECLAIM,
    CTRL_FINISH
  } ctrl_state_e;

  // ---------------------------------------------------------------------------
  // HOST TABLE SEARCH
  // ---------------------------------------------------------------------------
  localparam int unsigned SearchNodes = 256;  // covers the largest bucket budget
  localparam int unsigned SearchIndexW = $clog2(SearchNodes);
  localparam int unsigned SlotW = $clog2(HostSlotsPerBucket);
  localparam int unsigned MoveLimitW = 4;
  localparam int unsigned BucketBudgetW = 8;

  // One bucket of the breadth-first search. Node 0 and 1 are the key's own
  // buckets, and every later node was reached by moving the entry in slot
  // parent_slot of its parent.
  typedef struct packed {
    logic                    way;
    logic [HostBucketW-1:0]  bucket;
    logic [SearchIndexW-1:0] parent;
    logic [SlotW-1:0]        parent_slot;
    logic [HostBucketW-1:0]  parent_bucket;
    logic [MoveLimitW-1:0]   depth;
  } search_node_t;

  // Decoded route command handed to the host and long-prefix engines. The
  // address is masked to the length, an IPv4 address in bits 31:0.
  typedef struct packed {
    opcode_e               opcode;
    family_e               family;
    logic [VrfW-1:0]       vrf;
    logic [PrefixLenW-1:0] length;
    route_res_t            result;
    logic [AddrW-1:0]      addr;
  } route_cmd_t;

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  function automatic logic [BlockOrderW-1:0] block_order(input logic [WordCountW-1:0] words);
    if (words <= WordCountW'(1)) return BlockOrderW'(0);
    if (words <= WordCountW'(2)) return BlockOrderW'(1);
    if (words <= WordCountW'(4)) return BlockOrderW'(2);
    if (words <= WordCountW'(8)) return BlockOrderW'(3);
    if (words <= WordCountW'(16)) return BlockOrderW'(4);
    if (words <= WordCountW'(32)) return BlockOrderW'(5);
    return BlockOrderW'(6);
  endfunction

  // Words holding n route results, four to a word
  function automatic logic [WordCountW-1:0] result_words(input logic [RankW-1:0] count);
    logic [RankW+1:0] sum;
    sum = (RankW + 2)'(count) + (RankW + 2)'(3);
    return WordCountW'(sum >> 2);
  endfunction

  // Callers pass at most 126 set bits
  function automatic logic [RankW-1:0] popcount_128(input logic [127:0] bits);
    logic [RankW:0] total;
    total = '0;
    for (int i = 0; i < 128; i++) total = total + (RankW + 1)'(bits[i]);
    return RankW'(total);
  endfunction

  function automatic int unsigned bank_depth(input int unsigned bank);
    case (bank)
      0: return TrieL2Depth;
      1: return TrieL3Depth;
      2: return TrieL4Depth;
      3: return TrieL5Depth;
      4: return TrieL6Depth;
      5: return TrieL7Depth;
      6: return TrieL8Depth;
      7: return TrieL9Depth;
      8: return TrieL10Depth;
      9: return TrieL11Depth;
      default: return ResultDepth;
    endcase
  endfunction

  function automatic mem_id_e level_mem(input logic [LevelW-1:0] level);
    return mem_id_e'(MemIdW'(level) - MemIdW'(1));
  endfunction

  function automatic logic [BankW-1:0] level_bank(input logic [LevelW-1:0] level);
    return BankW'(level - LevelW'(2));
  endfunction

endpackage
