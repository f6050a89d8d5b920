// Shared sizes, formats and constants of the Uaru-LPM lookup engine.
package uaru_pkg;

  // ---------------------------------------------------------------------------
  // TABLE SIZES
  // ---------------------------------------------------------------------------
  // The shipped build uses the full sizes. UARU_SIZE_SMALL shrinks every table
  // for tests that must reach exhaustion quickly, and changes no format.
`ifdef UARU_SIZE_SMALL
  localparam int unsigned TrieL2Depth = 256;
  localparam int unsigned TrieL3Depth = 256;
  localparam int unsigned TrieL4Depth = 512;
  localparam int unsigned TrieL5Depth = 256;
  localparam int unsigned TrieL6Depth = 256;
  localparam int unsigned TrieL7Depth = 256;
  localparam int unsigned TrieL8Depth = 256;
  localparam int unsigned TrieL9Depth = 256;
  localparam int unsigned TrieL10Depth = 256;
  localparam int unsigned TrieL11Depth = 256;
  localparam int unsigned ResultDepth = 512;
  localparam int unsigned NextHopDepth = 1024;
  localparam int unsigned EcmpGroupDepth = 128;
  localparam int unsigned EcmpMemberDepth = 2048;
  localparam int unsigned HostBuckets = 64;
  localparam int unsigned LongPrefixEntries = 16;
  localparam int unsigned AclNodeDepth = 256;
  localparam int unsigned AclRows = 128;
  localparam int unsigned RuleCounterDepth = 256;
  localparam int unsigned NhCounterDepth = 1024;
`else
  localparam int unsigned TrieL2Depth = 16384;
  localparam int unsigned TrieL3Depth = 32768;
  localparam int unsigned TrieL4Depth = 65536;
  localparam int unsigned TrieL5Depth = 16384;
  localparam int unsigned TrieL6Depth = 32768;
  localparam int unsigned TrieL7Depth = 32768;
  localparam int unsigned TrieL8Depth = 32768;
  localparam int unsigned TrieL9Depth = 8192;
  localparam int unsigned TrieL10Depth = 8192;
  localparam int unsigned TrieL11Depth = 4096;
  localparam int unsigned ResultDepth = 131072;
  localparam int unsigned NextHopDepth = 65536;
  localparam int unsigned EcmpGroupDepth = 4096;
  localparam int unsigned EcmpMemberDepth = 65536;
  localparam int unsigned HostBuckets = 12288;
  localparam int unsigned LongPrefixEntries = 128;
  localparam int unsigned AclNodeDepth = 4096;
  localparam int unsigned AclRows = 2048;
  localparam int unsigned RuleCounterDepth = 16384;
  localparam int unsigned NhCounterDepth = 65536;
`endif

  localparam int unsigned NumVrf = 256;
  localparam int unsigned NumFamily = 2;
  localparam int unsigned TrieRootDepth = NumVrf * NumFamily;
  localparam int unsigned NumProfile = 64;
  localparam int unsigned HostWays = 2;
  localparam int unsigned HostSlotsPerBucket = 4;
  localparam int unsigned HostBanks = HostWays * HostSlotsPerBucket;
  localparam int unsigned AclTables = 64;
  localparam int unsigned AclRootDepth = AclTables * 2;
  localparam int unsigned AclCutLevels = 8;
  localparam int unsigned AclLevels = AclCutLevels + 1;  // root and 8 cut levels
  localparam int unsigned AclLanes = 8;
  localparam int unsigned AclSlotsPerRow = 16;  // 16 IPv4 or 8 IPv6 rules
  localparam int unsigned AclMaxLeafRules = 8;

  // ---------------------------------------------------------------------------
  // BASIC WIDTHS
  // ---------------------------------------------------------------------------
  localparam int unsigned TagW = 16;
  localparam int unsigned ClassW = 6;
  localparam int unsigned VrfW = 8;
  localparam int unsigned PktLenW = 16;
  localparam int unsigned AddrW = 128;
  localparam int unsigned Ipv4W = 32;
  localparam int unsigned PortW = 16;
  localparam int unsigned ProtoW = 8;
  localparam int unsigned DscpW = 6;
  localparam int unsigned TcpFlagsW = 8;
  localparam int unsigned PrefixLenW = 8;
  localparam int unsigned HashW = 32;
  localparam int unsigned KeyNumW = 32;
  localparam int unsigned BubbleSeqW = 16;
  localparam int unsigned NextHopIdxW = 16;
  localparam int unsigned EcmpGroupIdxW = 12;
  localparam int unsigned EcmpSlotCountW = 13;
  localparam int unsigned EgressPortW = 8;
  localparam int unsigned RewriteIdxW = 16;
  localparam int unsigned QosW = 4;
  localparam int unsigned RuleIdW = 14;

  localparam int unsigned KeyAxisW = 512;
  localparam int unsigned ResultAxisW = 128;
  localparam int unsigned CmdAxisW = 128;
  localparam int unsigned CplAxisW = 128;
  localparam int unsigned CsrAddrW = 12;
  localparam int unsigned CsrDataW = 32;

  // ---------------------------------------------------------------------------
  // TRIE FORMAT
  // ---------------------------------------------------------------------------
  localparam int unsigned Stride = 6;
  localparam int unsigned NumTrieLevel = 11;
  localparam int unsigned Ipv4TrieLevels = 6;
  localparam int unsigned IntBitmapW = 126;  // 2 + 4 + ... + 64
  localparam int unsigned ExtBitmapW = 64;
  localparam int unsigned ChildBaseW = 16;
  localparam int unsigned ResultBaseW = 17;
  localparam int unsigned ResultsPerWord = 4;
  localparam int unsigned RouteResW = 18;
  localparam int unsigned TrieNodeW = 224;
  localparam int unsigned TrieRootW = TrieNodeW + 1 + RouteResW;
  localparam int unsigned ResultWordW = ResultsPerWord * RouteResW;
  localparam int unsigned MaxBlockWords = 64;
  localparam int unsigned BlockOrderW = 3;  // orders 0 to 6, sizes 1 to 64 words

  // ---------------------------------------------------------------------------
  // OTHER TABLE WORDS
  // ---------------------------------------------------------------------------
  localparam int unsigned NextHopW = 32;
  localparam int unsigned EcmpGroupW = 32;
  localparam int unsigned EcmpMemberW = 16;

  // ---------------------------------------------------------------------------
  // SECDED
  // ---------------------------------------------------------------------------
  // Extended Hamming code: r check bits with 2**r >= data + r + 1, plus one
  // overall parity bit.
  function automatic int unsigned ecc_hamming_bits(input int unsigned data_w);
    int unsigned r;
    r = 1;
    while ((2 ** r) < (data_w + r + 1)) r++;
    return r;
  endfunction

  function automatic int unsigned ecc_check_bits(input int unsigned data_w);
    return ecc_hamming_bits(data_w) + 1;
  endfunction

  // ---------------------------------------------------------------------------
  // MAINTENANCE BUS
  // ---------------------------------------------------------------------------
  localparam int unsigned MaintDataW = 512;
  localparam int unsigned MaintCheckW = 16;
  localparam int unsigned MaintAddrW = 24;
  localparam int unsigned MemIdW = 6;
  localparam int unsigned NumRequester = 7;
  localparam int unsigned RequesterW = 3;

  // Fixed priority, lowest value first. The scrubber comes last.
  typedef enum logic [RequesterW-1:0] {
    REQ_HOST   = 3'd0,
    REQ_ROUTE  = 3'd1,
    REQ_ACL    = 3'd2,
    REQ_STATS  = 3'd3,
    REQ_INJECT = 3'd4,
    REQ_REPAIR = 3'd5,  // long-prefix entry reload from its golden copy
    REQ_SCRUB  = 3'd6
  } requester_e;

  // Error event ports, in this order on the fabric's input array
  localparam int unsigned RouteEccPorts = 12;  // roots, levels 2 to 11, results
  localparam int unsigned NexthopEccPorts = 3;  // group, member, next hop
  localparam int unsigned HostLpEccPorts = HostBanks + 2;  // slot banks, golden copy, compare array
  localparam int unsigned AclWalkEccPorts = AclLevels;  // roots and levels 2 to 9
  localparam int unsigned AclLeafEccPorts = AclLanes;
  localparam int unsigned StatsEccPorts = 2;  // rule and next-hop counters
  localparam int unsigned EccBaseRoute = 0;
  localparam int unsigned EccBaseNexthop = EccBaseRoute + RouteEccPorts;
  localparam int unsigned EccBaseHostLp = EccBaseNexthop + NexthopEccPorts;
  localparam int unsigned EccBaseAclWalk = EccBaseHostLp + HostLpEccPorts;
  localparam int unsigned EccBaseAclLeaf = EccBaseAclWalk + AclWalkEccPorts;
  localparam int unsigned EccBaseStats = EccBaseAclLeaf + AclLeafEccPorts;
  localparam int unsigned NumEccPort = EccBaseStats + StatsEccPorts;  // 44

  // Command executors outside the host interface
  localparam int unsigned NumExecutor = 3;

  typedef enum logic [1:0] {
    EXE_ACL    = 2'd0,
    EXE_STATS  = 2'd1,
    EXE_INJECT = 2'd2
  } executor_e;

  // ---------------------------------------------------------------------------
  // MEMORY IDS
  // ---------------------------------------------------------------------------
  typedef enum logic [MemIdW-1:0] {
    MEM_TRIE_L1      = 6'd0,
    MEM_TRIE_L2      = 6'd1,
    MEM_TRIE_L3      = 6'd2,
    MEM_TRIE_L4      = 6'd3,
    MEM_TRIE_L5      = 6'd4,
    MEM_TRIE_L6      = 6'd5,
    MEM_TRIE_L7      = 6'd6,
    MEM_TRIE_L8      = 6'd7,
    MEM_TRIE_L9      = 6'd8,
    MEM_TRIE_L10     = 6'd9,
    MEM_TRIE_L11     = 6'd10,
    MEM_ROUTE_RESULT = 6'd11,
    MEM_NEXT_HOP     = 6'd12,
    MEM_ECMP_GROUP   = 6'd13,
    MEM_ECMP_MEMBER  = 6'd14,
    MEM_HOST_SLOT0   = 6'd15,  // way 0 slot 0; bank way * 4 + slot
    MEM_HOST_SLOT1   = 6'd16,
    MEM_HOST_SLOT2   = 6'd17,
    MEM_HOST_SLOT3   = 6'd18,
    MEM_HOST_SLOT4   = 6'd19,
    MEM_HOST_SLOT5   = 6'd20,
    MEM_HOST_SLOT6   = 6'd21,
    MEM_HOST_SLOT7   = 6'd22,
    MEM_LP_GOLDEN    = 6'd23,
    MEM_LP_ARRAY     = 6'd24,
    MEM_ACL_ROOT     = 6'd25,
    MEM_ACL_L2       = 6'd26,
    MEM_ACL_L3       = 6'd27,
    MEM_ACL_L4       = 6'd28,
    MEM_ACL_L5       = 6'd29,
    MEM_ACL_L6       = 6'd30,
    MEM_ACL_L7       = 6'd31,
    MEM_ACL_L8       = 6'd32,
    MEM_ACL_L9       = 6'd33,
    MEM_ACL_LANE0    = 6'd34,
    MEM_ACL_LANE1    = 6'd35,
    MEM_ACL_LANE2    = 6'd36,
    MEM_ACL_LANE3    = 6'd37,
    MEM_ACL_LANE4    = 6'd38,
    MEM_ACL_LANE5    = 6'd39,
    MEM_ACL_LANE6    = 6'd40,
    MEM_ACL_LANE7    = 6'd41,
    MEM_RULE_COUNTER = 6'd42,
    MEM_NH_COUNTER   = 6'd43,
    MEM_ACL_VERSION  = 6'd44,  // ACL_SWITCH, performed at the intake
    MEM_BARRIER      = 6'd63
  } mem_id_e;

  // ---------------------------------------------------------------------------
  // PIPELINE STAGES
  // ---------------------------------------------------------------------------
  // Stage n is the cycle n clocks after a key's acceptance. A memory's access
  // stage is the cycle in which its macro pins carry the address, which its
  // wrapper registers from the stage before. Corrected data is registered at
  // the start of stage + 2.
  localparam int unsigned StageIntakeOut = 4;
  localparam int unsigned StageTrieL1 = StageIntakeOut + 1;  // 5
  localparam int unsigned TrieLevelCycles = 3;
  localparam int unsigned StageTrieOut = StageTrieL1 + NumTrieLevel * TrieLevelCycles;  // 38
  localparam int unsigned StageRouteResult = StageTrieOut + 1;  // 39, resolve and add at 38
  localparam int unsigned StageRouteOut = StageRouteResult + 3;  // 42
  localparam int unsigned StageMergeOut = StageRouteOut + 1;  // 43
  localparam int unsigned StageEcmpGroup = StageMergeOut;  // 43
  localparam int unsigned StageEcmpMember = StageEcmpGroup + 4;  // 47
  localparam int unsigned StageNextHop = StageEcmpMember + 3;  // 50, member word registered at 49
  localparam int unsigned StageResult = StageNextHop + 3;  // 53
  localparam int unsigned StageRetire = StageResult;  // every table read is done
  localparam int unsigned MemReadCycles = 2;
  localparam int unsigned StageVersion = 1;  // ACL version flip and sample
  localparam int unsigned StageHostBucket = 10;  // host slot banks
  localparam int unsigned StageLongPrefix = 6;  // compare array and its golden copy
  localparam int unsigned StageAclRoot = StageIntakeOut + 1;  // 5
  localparam int unsigned AclLevelCycles = 3;
  localparam int unsigned StageAclLane = StageAclRoot + AclLevels * AclLevelCycles;  // 32
  localparam int unsigned StageAclOut = StageRouteOut;  // 42, meets the route result
  localparam int unsigned StageCounter = StageResult;  // 53, counter read of the RMW
  localparam int unsigned Latency = StageResult + 3;  // 56 clocks from acceptance to tvalid
  localparam int unsigned ResultFifoDepth = 64;
  localparam int unsigned GraceCycles = 64;

  function automatic int unsigned trie_level_stage(input int unsigned level);
    return StageTrieL1 + (level - 1) * TrieLevelCycles;
  endfunction

  // Level 1 is the root bank
  function automatic int unsigned acl_level_stage(input int unsigned level);
    return StageAclRoot + (level - 1) * AclLevelCycles;
  endfunction

  // ---------------------------------------------------------------------------
  // PIPELINE SLOT
  // ---------------------------------------------------------------------------
  // Every valid slot that carries no key is a maintenance bubble. For a bubble,
  // key_num is the number of keys accepted before it.
  typedef struct packed {
    logic                  valid;
    logic                  key;
    logic [BubbleSeqW-1:0] seq;
    logic [KeyNumW-1:0]    key_num;
  } slot_t;

  // Modular order of bubble sequence numbers
  function automatic logic seq_ge(input logic [BubbleSeqW-1:0] a, input logic [BubbleSeqW-1:0] b);
    logic [BubbleSeqW-1:0] diff;
    diff = a - b;
    return ~diff[BubbleSeqW-1];
  endfunction

  // Only the valid and key bits matter here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic slot_is_bubble(input slot_t slot);
    return slot.valid & ~slot.key;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // MAINTENANCE ACCESS
  // ---------------------------------------------------------------------------
  typedef struct packed {
    requester_e            requester;
    mem_id_e               mem;
    logic [MaintAddrW-1:0] addr;
    logic                  write;
    logic                  raw;     // write check bits as given, read returns the raw word
    logic                  commit;  // the command's visible write
    logic                  clear;   // counter read that also clears
    logic                  flip;    // counter inject: XOR wcheck and wdata into the stored word
    logic [MaintCheckW-1:0] wcheck;
    logic [MaintDataW-1:0] wdata;
  } maint_req_t;

  // Head of the ordered access queue, seen by every memory
  typedef struct packed {
    logic                  valid;
    logic [BubbleSeqW-1:0] min_seq;
    maint_req_t            req;
  } maint_head_t;

  // Performed access, one-hot across memories, collected by OR
  typedef struct packed {
    logic                  valid;
    logic [BubbleSeqW-1:0] seq;
    logic [KeyNumW-1:0]    key_num;
  } maint_done_t;

  // Read response, two cycles after the access, collected by OR
  typedef struct packed {
    logic                   valid;
    requester_e             requester;
    mem_id_e                mem;
    logic [MaintAddrW-1:0]  addr;
    logic                   err_corr;
    logic                   err_uncorr;
    logic [MaintCheckW-1:0] syndrome;
    logic [MaintCheckW-1:0] rcheck;  // stored check bits
    logic [MaintDataW-1:0]  rdata;   // corrected data, or stored data when raw
  } maint_rsp_t;

  // Performed access as reported to the requesters and the sequencer
  typedef struct packed {
    logic                  valid;
    requester_e            requester;
    logic                  write;
    logic                  commit;
    logic [BubbleSeqW-1:0] seq;
    logic [KeyNumW-1:0]    key_num;
  } maint_perf_t;

  typedef enum logic [1:0] {
    ECC_SRC_LOOKUP = 2'd0,
    ECC_SRC_MAINT  = 2'd1,
    ECC_SRC_SCRUB  = 2'd2
  } ecc_source_e;

  typedef struct packed {
    logic                   valid;
    logic                   uncorr;  // 0 corrected, 1 uncorrectable
    ecc_source_e            source;
    mem_id_e                mem;
    logic [MaintAddrW-1:0]  addr;
    logic [MaintCheckW-1:0] syndrome;
  } ecc_event_t;

  // ERROR LOG
  localparam int unsigned ErrLogRepeatW = 15;

  typedef struct packed {
    logic [ErrLogRepeatW-1:0] repeat_count;  // 63:49, saturating
    ecc_source_e              source;        // 48:47
    logic                     uncorr;        // 46
    logic [MaintCheckW-1:0]   syndrome;      // 45:30
    logic [MaintAddrW-1:0]    addr;          // 29:6
    mem_id_e                  mem;           // 5:0
  } errlog_entry_t;

  // Log that ERRLOG_POP removes from
  typedef enum logic [1:0] {
    ERRLOG_SHOWN  = 2'd0,  // no snapshot held: the log of the entry shown
    ERRLOG_UNCORR = 2'd1,
    ERRLOG_CORR   = 2'd2,
    ERRLOG_NONE   = 2'd3   // snapshot taken with both logs empty
  } errlog_sel_e;

  typedef struct packed {
    logic                  active;
    logic [MaintAddrW-1:0] addr;
  } init_bus_t;

  // ---------------------------------------------------------------------------
  // KEY AND RESULT
  // ---------------------------------------------------------------------------
  typedef enum logic {
    FAMILY_IPV4 = 1'b0,
    FAMILY_IPV6 = 1'b1
  } family_e;

  // Key beat, LSB first: tag at bit 0. IPv4 addresses sit in bits 31:0 of
  // their 128-bit fields.
  typedef struct packed {
    logic [KeyAxisW-358-1:0] reserved;  // 511:358
    logic [TcpFlagsW-1:0]    tcp_flags;  // 357:350
    logic [DscpW-1:0]        dscp;       // 349:344
    logic [PortW-1:0]        dst_port;   // 343:328
    logic [PortW-1:0]        src_port;   // 327:312
    logic [ProtoW-1:0]       proto;      // 311:304
    logic [AddrW-1:0]        dst_addr;   // 303:176
    logic [AddrW-1:0]        src_addr;   // 175:48
    logic [PktLenW-1:0]      pkt_len;    // 47:32
    logic [VrfW-1:0]         vrf;        // 31:24
    logic                    reserved_23;  // 23
    family_e                 family;     // 22
    logic [ClassW-1:0]       ingress_class;  // 21:16
    logic [TagW-1:0]         tag;        // 15:0
  } key_t;

  typedef enum logic [3:0] {
    RES_FORWARD      = 4'd0,
    RES_NO_ROUTE     = 4'd1,
    RES_DENY         = 4'd2,
    RES_LOOKUP_ERROR = 4'd3,
    RES_BYPASS       = 4'd4
  } result_status_e;

  typedef enum logic [2:0] {
    SRC_NONE        = 3'd0,
    SRC_DEFAULT     = 3'd1,
    SRC_TRIE        = 3'd2,
    SRC_LONG_PREFIX = 3'd3,
    SRC_HOST        = 3'd4,
    SRC_REDIRECT    = 3'd5
  } route_source_e;

  typedef struct packed {
    logic [PrefixLenW-1:0]  match_len;    // 127:120
    logic [HashW-1:0]       flow_hash;    // 119:88
    logic [1:0]             reserved_86;  // 87:86
    logic [RuleIdW-1:0]     rule_id;      // 85:72
    logic [QosW-1:0]        qos;          // 71:68
    logic                   acl_count;    // 67
    logic                   acl_hit;      // 66
    logic                   punt;         // 65
    logic                   drop;         // 64
    logic [RewriteIdxW-1:0] rewrite_idx;  // 63:48
    logic [EgressPortW-1:0] egress_port;  // 47:40
    logic [NextHopIdxW-1:0] next_hop;     // 39:24
    logic                   reserved_23;  // 23
    route_source_e          source;       // 22:20
    result_status_e         status;       // 19:16
    logic [TagW-1:0]        tag;          // 15:0
  } result_t;

  // ---------------------------------------------------------------------------
  // ROUTE TABLE WORDS
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    RES_KIND_NEXT_HOP = 2'd0,
    RES_KIND_ECMP     = 2'd1
  } route_kind_e;

  typedef struct packed {
    route_kind_e            kind;
    logic [NextHopIdxW-1:0] index;
  } route_res_t;

  // Internal bitmap bit for relative length r (1 to 6) and the top r bits v
  // of the level's 6-bit chunk: (2**r - 2) + v.
  typedef struct packed {
    logic [ResultBaseW-1:0] result_base;  // 223:207, result memory word
    logic [ChildBaseW-1:0]  child_base;   // 206:191, next level bank word
    logic [ExtBitmapW-1:0]  ext_bitmap;   // 190:127
    logic [IntBitmapW-1:0]  int_bitmap;   // 126:1
    logic                   reserved;     // 0
  } trie_node_t;

  typedef struct packed {
    logic       default_valid;   // 242
    route_res_t default_result;  // 241:224
    trie_node_t node;            // 223:0
  } trie_root_t;

  typedef struct packed {
    logic [5:0]             reserved;     // 31:26
    logic                   punt;         // 25
    logic                   drop;         // 24
    logic [RewriteIdxW-1:0] rewrite_idx;  // 23:8
    logic [EgressPortW-1:0] egress_port;  // 7:0
  } next_hop_t;

  // A group with slot_count 0 has no members.
  typedef struct packed {
    logic [2:0]                reserved;    // 31:29
    logic [EcmpSlotCountW-1:0] slot_count;  // 28:16, 0 to 4096
    logic [NextHopIdxW-1:0]    slot_base;   // 15:0
  } ecmp_group_t;

  // A next hop or a rule counter word that exists in this build
  function automatic logic next_hop_in_range(input logic [NextHopIdxW-1:0] index);
    return 32'(index) < NextHopDepth;
  endfunction

  function automatic logic rule_counter_in_range(input logic [RuleIdW-1:0] rule_id);
    return 32'(rule_id) < RuleCounterDepth;
  endfunction

  // Kinds 2 and 3, and an index beyond its table, name nothing
  function automatic logic route_res_valid(input route_res_t result);
    case (result.kind)
      RES_KIND_NEXT_HOP: return next_hop_in_range(result.index);
      RES_KIND_ECMP: return 32'(result.index) < EcmpGroupDepth;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic ecmp_slots_in_range(input logic [NextHopIdxW-1:0] slot_base,
                                               input logic [EcmpSlotCountW-1:0] slot_count);
    return (32'(slot_base) + 32'(slot_count)) <= EcmpMemberDepth;
  endfunction

  // ---------------------------------------------------------------------------
  // HOST AND LONG-PREFIX TABLE WORDS
  // ---------------------------------------------------------------------------
  localparam int unsigned HostBucketW = $clog2(HostBuckets);
  localparam int unsigned LongPrefixIdxW = $clog2(LongPrefixEntries);
  localparam int unsigned HostSlotW = 156;
  localparam int unsigned HostHashLatency = 3;  // uaru_host_hash, input to bucket indexes
  localparam int unsigned LongPrefixW = 163;

  // One slot of a host bucket. An IPv4 address sits in bits 31:0, upper bits zero.
  typedef struct packed {
    logic             valid;    // 155
    family_e          family;   // 154
    logic [VrfW-1:0]  vrf;      // 153:146
    route_res_t       result;   // 145:128
    logic [AddrW-1:0] addr;     // 127:0
  } host_slot_t;

  // One IPv6 /65 to /127 route. Prefix bits beyond the length are zero.
  typedef struct packed {
    logic                  valid;   // 162
    logic [VrfW-1:0]       vrf;     // 161:154
    logic [PrefixLenW-1:0] length;  // 153:146
    route_res_t            result;  // 145:128
    logic [AddrW-1:0]      prefix;  // 127:0
  } lp_entry_t;

  // ---------------------------------------------------------------------------
  // ACL WORDS
  // ---------------------------------------------------------------------------
  localparam int unsigned AclTableW = $clog2(AclTables);
  localparam int unsigned AclNodeAddrW = 12;  // full-size level bank
  localparam int unsigned AclRowW = 11;  // full-size rule rows
  localparam int unsigned AclLaneW = $clog2(AclLanes);
  localparam int unsigned AclNodeW = 64;
  localparam int unsigned AclActionW = 25;
  localparam int unsigned AclRootW = AclNodeW + AclActionW + 2;  // 91
  localparam int unsigned AclLaneWordW = 512;
  localparam int unsigned AclRule4W = 256;
  localparam int unsigned AclRule6W = 452;
  localparam int unsigned AclCutIdxMaxW = 8;  // total width of the cuts of one node
  localparam int unsigned PortClassW = 8;
  localparam int unsigned PriorityW = 16;

  typedef enum logic [2:0] {
    ACL_F_SRC_ADDR   = 3'd0,
    ACL_F_DST_ADDR   = 3'd1,
    ACL_F_SRC_PORT   = 3'd2,
    ACL_F_DST_PORT   = 3'd3,
    ACL_F_PROTO      = 3'd4,
    ACL_F_DSCP       = 3'd5,
    ACL_F_TCP_FLAGS  = 3'd6,
    ACL_F_PORT_CLASS = 3'd7
  } acl_field_e;

  // Field bits [offset + width - 1 : offset], fields LSB aligned; width 0 is unused
  typedef struct packed {
    acl_field_e field;   // 13:11
    logic [6:0] offset;  // 10:4
    logic [3:0] width;   // 3:0
  } acl_cut_t;

  typedef enum logic [1:0] {
    ACL_NODE_EMPTY    = 2'd0,
    ACL_NODE_INTERNAL = 2'd1,
    ACL_NODE_LEAF     = 2'd2
  } acl_node_kind_e;

  // Internal node. The child index is {cut0, cut1, cut2} bits, cut0 on top.
  typedef struct packed {
    logic [7:0]              reserved;    // 63:56
    logic [AclNodeAddrW-1:0] child_base;  // 55:44, word in the next level bank
    acl_cut_t                cut2;        // 43:30
    acl_cut_t                cut1;        // 29:16
    acl_cut_t                cut0;        // 15:2
    acl_node_kind_e          kind;        // 1:0
  } acl_internal_t;

  // Leaf. Slot s is lane s/2, half s%2 for IPv4 and lane s for IPv6.
  typedef struct packed {
    logic [34:0]                reserved;   // 63:29
    logic [AclSlotsPerRow-1:0]  slot_mask;  // 28:13, at most 8 bits set
    logic [AclRowW-1:0]         row;        // 12:2
    acl_node_kind_e             kind;       // 1:0
  } acl_leaf_t;

  typedef struct packed {
    logic           deny;      // 24
    logic           redirect;  // 23
    logic           count;     // 22
    logic [QosW-1:0] qos;      // 21:18
    route_res_t     target;    // 17:0, redirect target
  } acl_action_t;

  // Root word at address {table, version}
  typedef struct packed {
    logic                valid;           // 90, an invalid root applies no ACL
    family_e             family;          // 89
    acl_action_t         default_action;  // 88:64
    logic [AclNodeW-1:0] node;            // 63:0, internal, leaf or empty
  } acl_root_t;

  typedef struct packed {
    logic                  valid;            // 255
    acl_action_t           action;           // 254:230
    logic [RuleIdW-1:0]    rule_id;          // 229:216
    logic [PriorityW-1:0]  rank;             // 215:200, lowest wins
    logic [PortClassW-1:0] port_class_mask;  // 199:192
    logic [PortClassW-1:0] port_class;       // 191:184
    logic [TcpFlagsW-1:0]  tcp_flags_mask;   // 183:176
    logic [TcpFlagsW-1:0]  tcp_flags;        // 175:168
    logic [DscpW-1:0]      dscp_mask;        // 167:162
    logic [DscpW-1:0]      dscp;             // 161:156
    logic [ProtoW-1:0]     proto_mask;       // 155:148
    logic [ProtoW-1:0]     proto;            // 147:140
    logic [PortW-1:0]      dst_port_hi;      // 139:124
    logic [PortW-1:0]      dst_port_lo;      // 123:108
    logic [PortW-1:0]      src_port_hi;      // 107:92
    logic [PortW-1:0]      src_port_lo;      // 91:76
    logic [5:0]            dst_len;          // 75:70, 0 to 32
    logic [5:0]            src_len;          // 69:64, 0 to 32
    logic [Ipv4W-1:0]      dst_prefix;       // 63:32
    logic [Ipv4W-1:0]      src_prefix;       // 31:0
  } acl_rule4_t;

  typedef struct packed {
    logic [AclLaneWordW-AclRule6W-1:0] reserved;  // 511:452
    logic                  valid;            // 451
    acl_action_t           action;           // 450:426
    logic [RuleIdW-1:0]    rule_id;          // 425:412
    logic [PriorityW-1:0]  rank;             // 411:396
    logic [PortClassW-1:0] port_class_mask;  // 395:388
    logic [PortClassW-1:0] port_class;       // 387:380
    logic [TcpFlagsW-1:0]  tcp_flags_mask;   // 379:372
    logic [TcpFlagsW-1:0]  tcp_flags;        // 371:364
    logic [DscpW-1:0]      dscp_mask;        // 363:358
    logic [DscpW-1:0]      dscp;             // 357:352
    logic [ProtoW-1:0]     proto_mask;       // 351:344
    logic [ProtoW-1:0]     proto;            // 343:336
    logic [PortW-1:0]      dst_port_hi;      // 335:320
    logic [PortW-1:0]      dst_port_lo;      // 319:304
    logic [PortW-1:0]      src_port_hi;      // 303:288
    logic [PortW-1:0]      src_port_lo;      // 287:272
    logic [7:0]            dst_len;          // 271:264, 0 to 128
    logic [7:0]            src_len;          // 263:256, 0 to 128
    logic [AddrW-1:0]      dst_prefix;       // 255:128
    logic [AddrW-1:0]      src_prefix;       // 127:0
  } acl_rule6_t;

  // ---------------------------------------------------------------------------
  // COUNTER WORDS
  // ---------------------------------------------------------------------------
  localparam int unsigned CounterW = 64;
  localparam int unsigned CounterWordW = 2 * CounterW;

  typedef struct packed {
    logic [CounterW-1:0] bytes;    // 127:64
    logic [CounterW-1:0] packets;  // 63:0
  } counter_word_t;

  // ---------------------------------------------------------------------------
  // LOOKUP PIPELINE RECORDS
  // ---------------------------------------------------------------------------
  // Intake output at StageIntakeOut
  typedef struct packed {
    slot_t                slot;
    logic [TagW-1:0]      tag;
    family_e              family;
    logic [VrfW-1:0]      vrf;
    logic [AddrW-1:0]     dst_addr;
    logic [HashW-1:0]     flow_hash;
    logic [PktLenW-1:0]   pkt_len;
    logic                 route_enable;
  } lookup_key_t;

  // Route lookup output at StageRouteOut
  typedef struct packed {
    slot_t                 slot;
    logic [TagW-1:0]       tag;
    family_e               family;
    logic [HashW-1:0]      flow_hash;
    logic [PktLenW-1:0]    pkt_len;
    logic                  route_enable;
    logic                  lookup_error;  // uncorrectable read in this key's path
    logic                  hit;
    route_source_e         source;
    route_res_t            result;
    logic [PrefixLenW-1:0] match_len;
  } route_out_t;

  // ACL key at StageIntakeOut, beside the route key
  typedef struct packed {
    slot_t                 slot;
    family_e               family;
    logic                  enable;    // the profile's ACL enable for the key's family
    logic [AclTableW-1:0]  table_id;  // the profile's table for the key's family
    logic                  version;   // active version sampled at StageVersion
    logic [AddrW-1:0]      src_addr;
    logic [AddrW-1:0]      dst_addr;
    logic [PortW-1:0]      src_port;
    logic [PortW-1:0]      dst_port;
    logic [ProtoW-1:0]     proto;
    logic [DscpW-1:0]      dscp;
    logic [TcpFlagsW-1:0]  tcp_flags;
    logic [PortClassW-1:0] port_class;
  } acl_key_t;

  // Walker to leaf matcher at StageAclLane
  typedef struct packed {
    acl_key_t                  key;
    logic                      apply;           // enabled and the root valid
    logic                      error;           // uncorrectable read or root of the other family
    logic                      leaf;            // a leaf was reached
    logic [AclRowW-1:0]        row;
    logic [AclSlotsPerRow-1:0] slot_mask;
    acl_action_t               default_action;
  } acl_walk_out_t;

  // Leaf matcher to the merge at StageAclOut
  typedef struct packed {
    logic               apply;
    logic               error;
    logic               hit;      // a rule matched
    acl_action_t        action;   // the rule's action, or the default action without a hit
    logic [RuleIdW-1:0] rule_id;  // zero without a hit
  } acl_out_t;

  // Root table word address
  function automatic logic [8:0] trie_root_addr(input family_e family, input logic [VrfW-1:0] vrf);
    return {family, vrf};
  endfunction

  // ---------------------------------------------------------------------------
  // PROFILE
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0]   port_class;    // 31:24
    logic [5:0]   acl6_table;    // 23:18
    logic         acl6_enable;   // 17
    logic [5:0]   acl4_table;    // 16:11
    logic         acl4_enable;   // 10
    logic         route_enable;  // 9
    logic         vrf_override;  // 8
    logic [VrfW-1:0] vrf;        // 7:0
  } profile_t;

  // ---------------------------------------------------------------------------
  // COMMANDS AND COMPLETIONS
  // ---------------------------------------------------------------------------
  localparam int unsigned MaxCmdBeats = 5;
  localparam int unsigned CmdPayloadW = (CmdAxisW - 32) + (MaxCmdBeats - 1) * CmdAxisW;  // 608
  localparam int unsigned BeatCountW = 4;

  typedef enum logic [7:0] {
    OP_ROUTE_ADD      = 8'h01,
    OP_ROUTE_DEL      = 8'h02,
    OP_ROUTE_MOD      = 8'h03,
    OP_NH_WRITE       = 8'h10,
    OP_ECMP_GROUP     = 8'h11,
    OP_ECMP_MEMBER    = 8'h12,
    OP_ACL_NODE       = 8'h20,
    OP_ACL_RULE       = 8'h21,
    OP_ACL_ROOT       = 8'h22,
    OP_ACL_SWITCH     = 8'h23,
    OP_COUNTER_READ   = 8'h30,
    OP_MEM_READ       = 8'h40,
    OP_MEM_WRITE      = 8'h41,
    OP_MEM_INJECT     = 8'h42,
    OP_SYNC           = 8'h50
  } opcode_e;

  typedef enum logic [7:0] {
    ST_OK            = 8'd0,
    ST_EXISTS        = 8'd1,
    ST_NOT_FOUND     = 8'd2,
    ST_OUT_OF_MEMORY = 8'd3,
    ST_TABLE_FULL    = 8'd4,
    ST_BAD_COMMAND   = 8'd5,
    ST_ECC_ERROR     = 8'd6,
    ST_UNSUPPORTED   = 8'd7
  } cmd_status_e;

  // First beat of a command
  typedef struct packed {
    logic [CmdAxisW-33:0]  payload;   // 127:32
    logic [TagW-1:0]       tag;       // 31:16
    logic [3:0]            reserved;  // 15:12
    logic [BeatCountW-1:0] beats;     // 11:8, beats in the command
    opcode_e               opcode;    // 7:0
  } cmd_header_t;

  // Whole command as handed to an executor. The payload is the header's
  // payload field followed by the later beats.
  typedef struct packed {
    opcode_e               opcode;
    logic [TagW-1:0]       tag;
    logic [BeatCountW-1:0] beats;
    logic [CmdPayloadW-1:0] payload;
  } cmd_t;

  typedef struct packed {
    logic [CmdPayloadW-1:224] unused;
    logic [AddrW-1:0]       prefix;     // 223:96
    logic [95:42]           reserved_42;
    route_res_t             result;     // 41:24
    logic [VrfW-1:0]        vrf;        // 23:16
    logic [6:0]             reserved_9;
    family_e                family;     // 8
    logic [PrefixLenW-1:0]  length;     // 7:0
  } cmd_route_t;

  typedef struct packed {
    logic [CmdPayloadW-1:48] unused;
    logic [31:0]             word;   // 47:16
    logic [15:0]             index;  // 15:0
  } cmd_table_write_t;

  typedef struct packed {
    logic [CmdPayloadW-1:96] data;        // 607:96
    logic [95:49]            reserved_49;
    logic                    encode;      // 48, compute the check bits
    logic [MaintCheckW-1:0]  check;       // 47:32
    logic [MaintAddrW-1:0]   addr;        // 31:8
    logic [1:0]              reserved_6;
    mem_id_e                 mem;         // 5:0
  } cmd_mem_t;

  // ACL_NODE: one word of cut level 2 to 9
  typedef struct packed {
    logic [CmdPayloadW-1:128] unused;
    logic [AclNodeW-1:0]      node;          // 127:64
    logic [63:20]             reserved_20;
    logic [AclNodeAddrW-1:0]  addr;          // 19:8
    logic [3:0]               reserved_4;
    logic [3:0]               level;         // 3:0, 2 to 9
  } cmd_acl_node_t;

  // ACL_ROOT: root word {table, version}
  typedef struct packed {
    logic [CmdPayloadW-1:96+AclRootW] unused;
    logic [AclRootW-1:0]      root;         // 186:96
    logic [95:9]              reserved_9;
    logic                     version;      // 8
    logic [1:0]               reserved_6;
    logic [AclTableW-1:0]     table_id;     // 5:0
  } cmd_acl_root_t;

  // ACL_RULE: one lane word. The family selects the format checks.
  typedef struct packed {
    logic [AclLaneWordW-1:0]  word;         // 607:96
    logic [95:25]             reserved_25;
    family_e                  family;       // 24
    logic [23:19]             reserved_19;
    logic [AclRowW-1:0]       row;          // 18:8
    logic [4:0]               reserved_3;
    logic [AclLaneW-1:0]      lane;         // 2:0
  } cmd_acl_rule_t;

  // ACL_SWITCH
  typedef struct packed {
    logic [CmdPayloadW-1:6]   unused;
    logic [AclTableW-1:0]     table_id;     // 5:0
  } cmd_acl_switch_t;

  // COUNTER_READ
  typedef struct packed {
    logic [CmdPayloadW-1:33]  unused;
    logic                     clear;        // 32
    logic [MaintAddrW-1:0]    index;        // 31:8
    logic [1:0]               reserved_6;
    mem_id_e                  mem;          // 5:0, rule or next-hop counters
  } cmd_counter_t;

  // MEM_INJECT. Bit i below the word's data width is data bit i, above it
  // check bit i - width.
  typedef struct packed {
    logic [CmdPayloadW-1:58]  unused;
    logic [9:0]               bit_b;        // 57:48
    logic                     two_bits;     // 47, flip bit_b too
    logic [4:0]               reserved_42;
    logic [9:0]               bit_a;        // 41:32
    logic [MaintAddrW-1:0]    addr;         // 31:8
    logic [1:0]               reserved_6;
    mem_id_e                  mem;          // 5:0
  } cmd_inject_t;

  localparam int unsigned CplDataW = 32;

  typedef struct packed {
    logic [CplDataW-1:0]   data;          // 127:96
    logic [KeyNumW-1:0]    commit_point;  // 95:64
    logic [23:0]           reserved_40;   // 63:40
    cmd_status_e           status;        // 39:32
    logic [TagW-1:0]       tag;           // 31:16
    logic [3:0]            reserved_12;   // 15:12
    logic [BeatCountW-1:0] beats;         // 11:8
    opcode_e               opcode;        // 7:0
  } cpl_header_t;

  function automatic logic [BeatCountW-1:0] cmd_beats(input opcode_e opcode);
    case (opcode)
      OP_ROUTE_ADD, OP_ROUTE_DEL, OP_ROUTE_MOD: return 4'd2;
      OP_NH_WRITE, OP_ECMP_GROUP, OP_ECMP_MEMBER: return 4'd1;
      OP_ACL_NODE, OP_ACL_ROOT: return 4'd2;
      OP_ACL_RULE: return 4'd5;
      OP_ACL_SWITCH, OP_COUNTER_READ, OP_MEM_READ, OP_MEM_INJECT, OP_SYNC: return 4'd1;
      OP_MEM_WRITE: return 4'd5;
      default: return 4'd0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // MEMORY MAP
  // ---------------------------------------------------------------------------
  function automatic int unsigned mem_depth(input mem_id_e mem);
    case (mem)
      MEM_TRIE_L1: return TrieRootDepth;
      MEM_TRIE_L2: return TrieL2Depth;
      MEM_TRIE_L3: return TrieL3Depth;
      MEM_TRIE_L4: return TrieL4Depth;
      MEM_TRIE_L5: return TrieL5Depth;
      MEM_TRIE_L6: return TrieL6Depth;
      MEM_TRIE_L7: return TrieL7Depth;
      MEM_TRIE_L8: return TrieL8Depth;
      MEM_TRIE_L9: return TrieL9Depth;
      MEM_TRIE_L10: return TrieL10Depth;
      MEM_TRIE_L11: return TrieL11Depth;
      MEM_ROUTE_RESULT: return ResultDepth;
      MEM_NEXT_HOP: return NextHopDepth;
      MEM_ECMP_GROUP: return EcmpGroupDepth;
      MEM_ECMP_MEMBER: return EcmpMemberDepth;
      MEM_HOST_SLOT0, MEM_HOST_SLOT1, MEM_HOST_SLOT2, MEM_HOST_SLOT3, MEM_HOST_SLOT4,
      MEM_HOST_SLOT5, MEM_HOST_SLOT6, MEM_HOST_SLOT7: return HostBuckets;
      MEM_LP_GOLDEN, MEM_LP_ARRAY: return LongPrefixEntries;
      MEM_ACL_ROOT: return AclRootDepth;
      MEM_ACL_L2, MEM_ACL_L3, MEM_ACL_L4, MEM_ACL_L5, MEM_ACL_L6, MEM_ACL_L7, MEM_ACL_L8,
      MEM_ACL_L9: return AclNodeDepth;
      MEM_ACL_LANE0, MEM_ACL_LANE1, MEM_ACL_LANE2, MEM_ACL_LANE3, MEM_ACL_LANE4, MEM_ACL_LANE5,
      MEM_ACL_LANE6, MEM_ACL_LANE7: return AclRows;
      MEM_RULE_COUNTER: return RuleCounterDepth;
      MEM_NH_COUNTER: return NhCounterDepth;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned mem_data_w(input mem_id_e mem);
    case (mem)
      MEM_TRIE_L1: return TrieRootW;
      MEM_TRIE_L2, MEM_TRIE_L3, MEM_TRIE_L4, MEM_TRIE_L5, MEM_TRIE_L6, MEM_TRIE_L7,
      MEM_TRIE_L8, MEM_TRIE_L9, MEM_TRIE_L10, MEM_TRIE_L11: return TrieNodeW;
      MEM_ROUTE_RESULT: return ResultWordW;
      MEM_NEXT_HOP: return NextHopW;
      MEM_ECMP_GROUP: return EcmpGroupW;
      MEM_ECMP_MEMBER: return EcmpMemberW;
      MEM_HOST_SLOT0, MEM_HOST_SLOT1, MEM_HOST_SLOT2, MEM_HOST_SLOT3, MEM_HOST_SLOT4,
      MEM_HOST_SLOT5, MEM_HOST_SLOT6, MEM_HOST_SLOT7: return HostSlotW;
      MEM_LP_GOLDEN, MEM_LP_ARRAY: return LongPrefixW;
      MEM_ACL_ROOT: return AclRootW;
      MEM_ACL_L2, MEM_ACL_L3, MEM_ACL_L4, MEM_ACL_L5, MEM_ACL_L6, MEM_ACL_L7, MEM_ACL_L8,
      MEM_ACL_L9: return AclNodeW;
      MEM_ACL_LANE0, MEM_ACL_LANE1, MEM_ACL_LANE2, MEM_ACL_LANE3, MEM_ACL_LANE4, MEM_ACL_LANE5,
      MEM_ACL_LANE6, MEM_ACL_LANE7: return AclLaneWordW;
      MEM_RULE_COUNTER, MEM_NH_COUNTER: return CounterWordW;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned mem_stage(input mem_id_e mem);
    case (mem)
      MEM_TRIE_L1: return trie_level_stage(1);
      MEM_TRIE_L2: return trie_level_stage(2);
      MEM_TRIE_L3: return trie_level_stage(3);
      MEM_TRIE_L4: return trie_level_stage(4);
      MEM_TRIE_L5: return trie_level_stage(5);
      MEM_TRIE_L6: return trie_level_stage(6);
      MEM_TRIE_L7: return trie_level_stage(7);
      MEM_TRIE_L8: return trie_level_stage(8);
      MEM_TRIE_L9: return trie_level_stage(9);
      MEM_TRIE_L10: return trie_level_stage(10);
      MEM_TRIE_L11: return trie_level_stage(11);
      MEM_ROUTE_RESULT: return StageRouteResult;
      MEM_ECMP_GROUP: return StageEcmpGroup;
      MEM_ECMP_MEMBER: return StageEcmpMember;
      MEM_NEXT_HOP: return StageNextHop;
      MEM_HOST_SLOT0, MEM_HOST_SLOT1, MEM_HOST_SLOT2, MEM_HOST_SLOT3, MEM_HOST_SLOT4,
      MEM_HOST_SLOT5, MEM_HOST_SLOT6, MEM_HOST_SLOT7: return StageHostBucket;
      MEM_LP_GOLDEN, MEM_LP_ARRAY: return StageLongPrefix;
      MEM_ACL_ROOT: return acl_level_stage(1);
      MEM_ACL_L2: return acl_level_stage(2);
      MEM_ACL_L3: return acl_level_stage(3);
      MEM_ACL_L4: return acl_level_stage(4);
      MEM_ACL_L5: return acl_level_stage(5);
      MEM_ACL_L6: return acl_level_stage(6);
      MEM_ACL_L7: return acl_level_stage(7);
      MEM_ACL_L8: return acl_level_stage(8);
      MEM_ACL_L9: return acl_level_stage(9);
      MEM_ACL_LANE0, MEM_ACL_LANE1, MEM_ACL_LANE2, MEM_ACL_LANE3, MEM_ACL_LANE4, MEM_ACL_LANE5,
      MEM_ACL_LANE6, MEM_ACL_LANE7: return StageAclLane + 1;
      MEM_RULE_COUNTER, MEM_NH_COUNTER: return StageCounter;
      MEM_ACL_VERSION: return StageVersion;
      default: return 0;
    endcase
  endfunction

  function automatic logic mem_is_built(input mem_id_e mem);
    return mem_depth(mem) != 0;
  endfunction

  function automatic mem_id_e trie_mem(input int unsigned level);
    return mem_id_e'(MemIdW'(level - 1));
  endfunction

  function automatic mem_id_e host_slot_mem(input int unsigned bank);
    return mem_id_e'(MemIdW'(32'(MEM_HOST_SLOT0) + bank));
  endfunction

  // Level 1 is the root bank
  function automatic mem_id_e acl_level_mem(input int unsigned level);
    return (level == 1) ? MEM_ACL_ROOT : mem_id_e'(MemIdW'(32'(MEM_ACL_L2) + level - 2));
  endfunction

  function automatic mem_id_e acl_lane_mem(input int unsigned lane);
    return mem_id_e'(MemIdW'(32'(MEM_ACL_LANE0) + lane));
  endfunction

  // One bit per memory id with words
  function automatic logic [2**MemIdW-1:0] built_mem_mask();
    logic [2**MemIdW-1:0] mask;
    mask = '0;
    for (int unsigned id = 0; id < 2 ** MemIdW; id++) begin
      mask[id] = mem_depth(mem_id_e'(id)) != 0;
    end
    return mask;
  endfunction

  function automatic logic mem_is_counter(input mem_id_e mem);
    return (mem == MEM_RULE_COUNTER) || (mem == MEM_NH_COUNTER);
  endfunction

  // ---------------------------------------------------------------------------
  // CSR MAP
  // ---------------------------------------------------------------------------
  localparam logic [CsrAddrW-1:0] CsrId = 12'h000;
  localparam logic [CsrAddrW-1:0] CsrVersion = 12'h004;
  localparam logic [CsrAddrW-1:0] CsrControl = 12'h008;
  localparam logic [CsrAddrW-1:0] CsrStatus = 12'h00C;
  localparam logic [CsrAddrW-1:0] CsrInitProgress = 12'h010;
  localparam logic [CsrAddrW-1:0] CsrConfig = 12'h014;
  localparam logic [CsrAddrW-1:0] CsrMoveLimit = 12'h018;
  localparam logic [CsrAddrW-1:0] CsrBucketBudget = 12'h01C;
  localparam logic [CsrAddrW-1:0] CsrIrqStatus = 12'h020;
  localparam logic [CsrAddrW-1:0] CsrIrqEnable = 12'h024;
  localparam logic [CsrAddrW-1:0] CsrKeysLo = 12'h030;
  localparam logic [CsrAddrW-1:0] CsrKeysHi = 12'h034;
  localparam logic [CsrAddrW-1:0] CsrResultsLo = 12'h038;
  localparam logic [CsrAddrW-1:0] CsrResultsHi = 12'h03C;
  localparam logic [CsrAddrW-1:0] CsrBubbles = 12'h040;
  localparam logic [CsrAddrW-1:0] CsrCommands = 12'h044;
  localparam logic [CsrAddrW-1:0] CsrCompletions = 12'h048;
  localparam logic [CsrAddrW-1:0] CsrEccCorrected = 12'h050;
  localparam logic [CsrAddrW-1:0] CsrEccUncorrectable = 12'h054;
  localparam logic [CsrAddrW-1:0] CsrErrLogStatus = 12'h060;
  localparam logic [CsrAddrW-1:0] CsrErrLogEntry0 = 12'h064;
  localparam logic [CsrAddrW-1:0] CsrErrLogEntry1 = 12'h068;
  localparam logic [CsrAddrW-1:0] CsrErrLogPop = 12'h06C;
  localparam logic [CsrAddrW-1:0] CsrScrubControl = 12'h070;
  localparam logic [CsrAddrW-1:0] CsrScrubInterval = 12'h074;
  localparam logic [CsrAddrW-1:0] CsrScrubTimer = 12'h078;
  localparam logic [CsrAddrW-1:0] CsrScrubPosition = 12'h07C;
  localparam logic [CsrAddrW-1:0] CsrHostRoutes = 12'h0B0;
  localparam logic [CsrAddrW-1:0] CsrLongPrefixRoutes = 12'h0B4;
  localparam logic [CsrAddrW-1:0] CsrAclVersionLo = 12'h0B8;
  localparam logic [CsrAddrW-1:0] CsrAclVersionHi = 12'h0BC;
  localparam logic [CsrAddrW-1:0] CsrScrubPasses = 12'h0C0;
  localparam logic [CsrAddrW-1:0] CsrCuckooMoves = 12'h0C4;
  localparam logic [CsrAddrW-1:0] CsrAllocFreeBase = 12'h080;  // 11 words: banks 2 to 11, results
  localparam logic [CsrAddrW-1:0] CsrProfileBase = 12'h100;  // 64 words

  localparam logic [31:0] IdValue = 32'h5541_5255;  // "UARU"
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam int unsigned NumAllocator = 11;
  localparam logic [3:0] MoveLimitDefault = 4'd8;
  localparam logic [7:0] BucketBudgetDefault = 8'd64;
  localparam logic [15:0] ScrubIntervalDefault = 16'd64;

  typedef struct packed {
    logic [31:0] value;
  } alloc_free_t;

endpackage
