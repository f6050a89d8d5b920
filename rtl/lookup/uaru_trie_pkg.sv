// Records carried down the trie walk, from the root read to the route result read.
package uaru_trie_pkg;

  import uaru_pkg::*;

  // ---------------------------------------------------------------------------
  // WIDTHS
  // ---------------------------------------------------------------------------
  localparam int unsigned RankW = 7;  // 0 to 125 entries below a match
  localparam int unsigned ChildOffsetW = 6;  // children below the key's chunk, 0 to 63
  localparam int unsigned ChildHighW = ChildBaseW - ChildOffsetW;
  // One bit above the largest entry, so a base near the top of the memory
  // does not wrap into it
  localparam int unsigned ResultEntryW = ResultBaseW + $clog2(ResultsPerWord) + 1;
  localparam int unsigned MaxIpv4TrieLen = 31;  // /32 belongs to the host table
  localparam int unsigned MaxIpv6TrieLen = 64;

  // ---------------------------------------------------------------------------
  // WALK RECORD
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                    valid;
    route_source_e           source;
    logic [PrefixLenW-1:0]   length;
    logic [ResultEntryW-1:0] entry;           // result memory entry, trie matches
    route_res_t              default_result;  // /0 route, default matches
  } trie_best_t;

  // Internal match of the previous level, turned into an entry one cycle
  // later: entry = result_base * 4 + prefix_rank + region_rank.
  typedef struct packed {
    logic                   valid;
    logic [PrefixLenW-1:0]  length;
    logic [ResultBaseW-1:0] result_base;
    logic [RankW-1:0]       prefix_rank;  // set bits in the regions of shorter lengths
    logic [RankW-1:0]       region_rank;  // set bits below the match in its own region
  } trie_pending_t;

  // Handed from one level to the next in the stage before the next access,
  // with the child word address already added.
  typedef struct packed {
    lookup_key_t           key;
    logic                  read;        // the receiving level reads its bank
    logic [ChildBaseW-1:0] child_addr;  // word of the next level's bank
    logic                  error;       // uncorrectable read so far
    trie_best_t            best;
    trie_pending_t         pending;
  } trie_walk_t;

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  // Level k consumes bits [127-6(k-1) -: 6], IPv4 addresses sit left-aligned.
  function automatic logic [Stride-1:0] trie_chunk(
      input family_e family, input logic [AddrW-1:0] dst_addr, input int unsigned level);
    logic [AddrW-1:0] trie_addr;
    trie_addr = (family == FAMILY_IPV4) ? {dst_addr[Ipv4W-1:0], {(AddrW - Ipv4W) {1'b0}}} : dst_addr;
    return trie_addr[AddrW-1-Stride*(level-1)-:Stride];
  endfunction

  // Adder tree over 64 bits. Narrower fields are zero-extended, and synthesis
  // drops the constant branches.
  function automatic logic [6:0] trie_popcount(input logic [63:0] bits);
    logic [1:0] sum2 [32];
    logic [2:0] sum4 [16];
    logic [3:0] sum8 [ 8];
    logic [4:0] sum16[ 4];
    logic [5:0] sum32[ 2];
    for (int i = 0; i < 32; i++) sum2[i] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
    for (int i = 0; i < 16; i++) sum4[i] = {1'b0, sum2[2*i]} + {1'b0, sum2[2*i+1]};
    for (int i = 0; i < 8; i++) sum8[i] = {1'b0, sum4[2*i]} + {1'b0, sum4[2*i+1]};
    for (int i = 0; i < 4; i++) sum16[i] = {1'b0, sum8[2*i]} + {1'b0, sum8[2*i+1]};
    for (int i = 0; i < 2; i++) sum32[i] = {1'b0, sum16[2*i]} + {1'b0, sum16[2*i+1]};
    return {1'b0, sum32[0]} + {1'b0, sum32[1]};
  endfunction

  // Child base plus offset as a carry select. The base and its upper part
  // plus one come straight from the corrected word, so only the six-bit add
  // and a select follow the popcount.
  function automatic logic [ChildBaseW-1:0] trie_child_addr(input logic [ChildBaseW-1:0] base,
                                                            input logic [ChildOffsetW-1:0] offset);
    logic [ChildOffsetW:0] low_sum;
    logic [ChildHighW-1:0] high;
    logic [ChildHighW-1:0] high_carry;
    low_sum = {1'b0, base[ChildOffsetW-1:0]} + {1'b0, offset};
    high = base[ChildBaseW-1:ChildOffsetW];
    high_carry = high + ChildHighW'(1);
    return {low_sum[ChildOffsetW] ? high_carry : high, low_sum[ChildOffsetW-1:0]};
  endfunction

  // Child word at or above the next bank's depth, a carry out of the top
  // included. It follows the carry select above: both upper compares come
  // from the corrected word, and the low carry picks one. The depth must be
  // a multiple of 64.
  function automatic logic trie_child_beyond(input logic [ChildBaseW-1:0] base,
                                             input logic [ChildOffsetW-1:0] offset,
                                             input int unsigned depth);
    logic [ChildOffsetW:0] low_sum;
    logic [  ChildHighW:0] high;
    logic [  ChildHighW:0] high_limit;
    low_sum = {1'b0, base[ChildOffsetW-1:0]} + {1'b0, offset};
    high = {1'b0, base[ChildBaseW-1:ChildOffsetW]};
    high_limit = (ChildHighW + 1)'(depth >> ChildOffsetW);
    return low_sum[ChildOffsetW] ? ((high + 1'b1) >= high_limit) : (high >= high_limit);
  endfunction

  function automatic trie_best_t trie_resolve(input trie_pending_t pending, input trie_best_t best);
    trie_best_t resolved;
    resolved = best;
    if (pending.valid) begin
      resolved.valid = 1'b1;
      resolved.source = SRC_TRIE;
      resolved.length = pending.length;
      resolved.entry = {pending.result_base, {$clog2(ResultsPerWord) {1'b0}}} +
          ResultEntryW'(pending.prefix_rank) + ResultEntryW'(pending.region_rank);
    end
    return resolved;
  endfunction

  // ---------------------------------------------------------------------------
  // HOST AND LONG-PREFIX MATCHES
  // ---------------------------------------------------------------------------
  // Carried beside the walk to the route result stage
  typedef struct packed {
    logic                  error;   // uncorrectable entry the key depends on
    logic                  hit;
    logic [PrefixLenW-1:0] length;
    route_res_t            result;
  } table_match_t;

endpackage
