// Route lookup: trie, host table, long-prefix table and the route result memory.
module uaru_route_lookup
  import uaru_pkg::*;
  import uaru_trie_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  slot_t       intake_route_slot_s1,
    input  lookup_key_t intake_route_key_s4,
    input  maint_head_t fabric_ram_head,
    input  init_bus_t   fabric_ram_init,
    output maint_done_t route_fabric_done,
    output maint_rsp_t  route_fabric_rsp,
    output ecc_event_t  route_fabric_ecc       [NumTrieLevel+1],
    output ecc_event_t  hostlp_fabric_ecc      [HostLpEccPorts],
    output logic        repair_fabric_req_valid,
    output maint_req_t  repair_fabric_req,
    input  logic        fabric_repair_req_ready,
    input  maint_perf_t fabric_req_perf,
    input  maint_rsp_t  fabric_req_rsp,
    output logic        repair_intake_pending,
    output route_out_t  route_nexthop_out_s42
);

  localparam int unsigned NumRouteMem = NumTrieLevel + 1;
  localparam int unsigned ResultMem = NumTrieLevel;  // port index of the result memory
  localparam int unsigned RootAddrW = $clog2(TrieRootDepth);
  localparam int unsigned ResultAddrW = (ResultDepth > 1) ? $clog2(ResultDepth) : 1;
  localparam int unsigned StageSlotIn = 1;
  localparam int unsigned StageRootAddr = StageTrieL1 - 1;  // 4

  if (StageRootAddr != StageIntakeOut || StageTrieOut != trie_level_stage(
          NumTrieLevel
      ) + 3) begin : g_bad_stage
    $error("uaru_route_lookup stages do not match the package");
  end

  maint_done_t ram_route_done [                NumRouteMem];
  maint_rsp_t  ram_route_rsp  [                NumRouteMem];

  // Walk handed to each level in the stage before its access, then the walk
  // leaving the last level
  trie_walk_t  level_walk     [           2:NumTrieLevel+1];

  // ---------------------------------------------------------------------------
  // HEAD COPY AND ROOT SLOT
  // ---------------------------------------------------------------------------
  // The root bank decides on its own copy of the slot, delayed from the intake
  // slot to the root's address stage.
  maint_head_t route_ram_head;
  slot_t       root_slot_q    [StageSlotIn+1:StageRootAddr];
  logic        root_valid_q   [StageSlotIn+1:StageRootAddr];
  slot_t       root_slot_s4;

  uaru_head_copy u_head_copy (
      .clk             (clk),
      .rst_n           (rst_n),
      .fabric_unit_head(fabric_ram_head),
      .unit_ram_head   (route_ram_head)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = StageSlotIn + 1; s <= StageRootAddr; s++) root_valid_q[s] <= 1'b0;
    end else begin
      if (intake_route_slot_s1.valid || root_valid_q[StageSlotIn+1]) begin
        root_valid_q[StageSlotIn+1] <= intake_route_slot_s1.valid;
      end
      for (int s = StageSlotIn + 2; s <= StageRootAddr; s++) begin
        if (root_valid_q[s-1] || root_valid_q[s]) root_valid_q[s] <= root_valid_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (intake_route_slot_s1.valid) root_slot_q[StageSlotIn+1] <= intake_route_slot_s1;
    for (int s = StageSlotIn + 2; s <= StageRootAddr; s++) begin
      if (root_valid_q[s-1]) root_slot_q[s] <= root_slot_q[s-1];
    end
  end

  always_comb begin
    root_slot_s4 = root_slot_q[StageRootAddr];
    root_slot_s4.valid = root_valid_q[StageRootAddr];
  end

  // ---------------------------------------------------------------------------
  // ROOT TABLE
  // ---------------------------------------------------------------------------
  logic                 root_ram_rd_en_s4;
  logic [RootAddrW-1:0] root_ram_addr_s4;
  logic [TrieRootW-1:0] ram_root_data_s7;
  logic                 ram_root_err_s7;

  uaru_ecc_ram #(
      .MemId(MEM_TRIE_L1),
      .Depth(TrieRootDepth),
      .DataW(TrieRootW)
  ) u_root_ram (
      .clk                 (clk),
      .rst_n               (rst_n),
      .slot_sm1            (root_slot_s4),
      .lookup_ram_rd_en_sm1(root_ram_rd_en_s4),
      .lookup_ram_addr_sm1 (root_ram_addr_s4),
      .ram_lookup_data_s2  (ram_root_data_s7),
      .ram_lookup_err_s2   (ram_root_err_s7),
      .fabric_ram_head     (route_ram_head),
      .ram_fabric_done     (ram_route_done[0]),
      .ram_fabric_rsp      (ram_route_rsp[0]),
      .fabric_ram_init     (fabric_ram_init),
      .ram_fabric_ecc      (route_fabric_ecc[0])
  );

  uaru_trie_root u_root (
      .clk                (clk),
      .rst_n              (rst_n),
      .intake_route_key_s4(intake_route_key_s4),
      .root_ram_rd_en_s4  (root_ram_rd_en_s4),
      .root_ram_addr_s4   (root_ram_addr_s4),
      .ram_root_data_s7   (ram_root_data_s7),
      .ram_root_err_s7    (ram_root_err_s7),
      .root_level_walk_s7 (level_walk[2])
  );

  // ---------------------------------------------------------------------------
  // TRIE LEVELS 2 TO 11
  // ---------------------------------------------------------------------------
  for (genvar k = 2; k <= NumTrieLevel; k++) begin : g_level
    localparam mem_id_e MemId = trie_mem(k);
    localparam int unsigned Depth = mem_depth(MemId);
    localparam int unsigned RamAddrW = (Depth > 1) ? $clog2(Depth) : 1;

    logic                 level_ram_rd_en;
    logic [ RamAddrW-1:0] level_ram_addr;
    logic [TrieNodeW-1:0] ram_level_node;
    logic                 ram_level_err;

    uaru_ecc_ram #(
        .MemId(MemId),
        .Depth(Depth),
        .DataW(TrieNodeW)
    ) u_ram (
        .clk                 (clk),
        .rst_n               (rst_n),
        .slot_sm1            (level_walk[k].key.slot),
        .lookup_ram_rd_en_sm1(level_ram_rd_en),
        .lookup_ram_addr_sm1 (level_ram_addr),
        .ram_lookup_data_s2  (ram_level_node),
        .ram_lookup_err_s2   (ram_level_err),
        .fabric_ram_head     (route_ram_head),
        .ram_fabric_done     (ram_route_done[k-1]),
        .ram_fabric_rsp      (ram_route_rsp[k-1]),
        .fabric_ram_init     (fabric_ram_init),
        .ram_fabric_ecc      (route_fabric_ecc[k-1])
    );

    uaru_trie_level #(
        .Level(k)
    ) u_level (
        .clk                  (clk),
        .rst_n                (rst_n),
        .parent_level_walk_sm1(level_walk[k]),
        .level_ram_rd_en_sm1  (level_ram_rd_en),
        .level_ram_addr_sm1   (level_ram_addr),
        .ram_level_node_s2    (ram_level_node),
        .ram_level_err_s2     (ram_level_err),
        .level_child_walk_s2  (level_walk[k+1])
    );
  end

  // ---------------------------------------------------------------------------
  // HOST TABLE
  // ---------------------------------------------------------------------------
  // Both tables hand their match over in the route result's access stage.
  maint_done_t  host_route_done;
  maint_rsp_t   host_route_rsp;
  logic         host_result_valid_s39;
  table_match_t host_result_match_s39;

  uaru_host_table u_host_table (
      .clk                  (clk),
      .rst_n                (rst_n),
      .intake_host_key_s4   (intake_route_key_s4),
      .fabric_ram_head      (fabric_ram_head),
      .fabric_ram_init      (fabric_ram_init),
      .host_fabric_done     (host_route_done),
      .host_fabric_rsp      (host_route_rsp),
      .host_fabric_ecc      (hostlp_fabric_ecc[0:HostBanks-1]),
      .host_result_valid_s39(host_result_valid_s39),
      .host_result_match_s39(host_result_match_s39)
  );

  // ---------------------------------------------------------------------------
  // LONG-PREFIX TABLE
  // ---------------------------------------------------------------------------
  maint_done_t  lp_route_done;
  maint_rsp_t   lp_route_rsp;
  logic         lp_result_valid_s39;
  table_match_t lp_result_match_s39;

  uaru_long_prefix u_long_prefix (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .intake_lp_key_s4       (intake_route_key_s4),
      .fabric_ram_head        (fabric_ram_head),
      .fabric_ram_init        (fabric_ram_init),
      .lp_fabric_done         (lp_route_done),
      .lp_fabric_rsp          (lp_route_rsp),
      .lp_fabric_ecc          (hostlp_fabric_ecc[HostBanks:HostBanks+1]),
      .repair_fabric_req_valid(repair_fabric_req_valid),
      .repair_fabric_req      (repair_fabric_req),
      .fabric_repair_req_ready(fabric_repair_req_ready),
      .fabric_req_perf        (fabric_req_perf),
      .fabric_req_rsp         (fabric_req_rsp),
      .repair_intake_pending  (repair_intake_pending),
      .lp_result_valid_s39    (lp_result_valid_s39),
      .lp_result_match_s39    (lp_result_match_s39)
  );

  // ---------------------------------------------------------------------------
  // ROUTE RESULT
  // ---------------------------------------------------------------------------
  slot_t                        result_ram_slot_s38;
  logic                         result_ram_rd_en_s38;
  logic       [ResultAddrW-1:0] result_ram_addr_s38;
  logic       [ResultWordW-1:0] ram_result_data_s41;
  logic                         ram_result_err_s41;
  ecc_event_t                   result_ecc_s41;  // before the drop of unused reads
  logic                         result_ecc_drop_s41;

  uaru_ecc_ram #(
      .MemId(MEM_ROUTE_RESULT),
      .Depth(ResultDepth),
      .DataW(ResultWordW)
  ) u_result_ram (
      .clk                 (clk),
      .rst_n               (rst_n),
      .slot_sm1            (result_ram_slot_s38),
      .lookup_ram_rd_en_sm1(result_ram_rd_en_s38),
      .lookup_ram_addr_sm1 (result_ram_addr_s38),
      .ram_lookup_data_s2  (ram_result_data_s41),
      .ram_lookup_err_s2   (ram_result_err_s41),
      .fabric_ram_head     (route_ram_head),
      .ram_fabric_done     (ram_route_done[ResultMem]),
      .ram_fabric_rsp      (ram_route_rsp[ResultMem]),
      .fabric_ram_init     (fabric_ram_init),
      .ram_fabric_ecc      (result_ecc_s41)
  );

  uaru_route_result u_result (
      .clk                  (clk),
      .rst_n                (rst_n),
      .trie_result_walk_s37 (level_walk[NumTrieLevel+1]),
      .host_result_valid_s39(host_result_valid_s39),
      .host_result_match_s39(host_result_match_s39),
      .lp_result_valid_s39  (lp_result_valid_s39),
      .lp_result_match_s39  (lp_result_match_s39),
      .result_ram_slot_s38  (result_ram_slot_s38),
      .result_ram_rd_en_s38 (result_ram_rd_en_s38),
      .result_ram_addr_s38  (result_ram_addr_s38),
      .ram_result_data_s41  (ram_result_data_s41),
      .ram_result_err_s41   (ram_result_err_s41),
      .result_ecc_drop_s41  (result_ecc_drop_s41),
      .route_nexthop_out_s42(route_nexthop_out_s42)
  );

  // A lookup read and a maintenance read never share a cycle, so the event of
  // a dropped lookup read is the only one in its cycle.
  assign route_fabric_ecc[ResultMem] =
      (result_ecc_drop_s41 && (result_ecc_s41.source == ECC_SRC_LOOKUP)) ? '0 : result_ecc_s41;

  // ---------------------------------------------------------------------------
  // MAINTENANCE RETURN
  // ---------------------------------------------------------------------------
  // At most one memory performs the head in a cycle, so an OR merges them.
  always_comb begin
    route_fabric_done = host_route_done | lp_route_done;
    route_fabric_rsp  = host_route_rsp | lp_route_rsp;
    for (int i = 0; i < NumRouteMem; i++) begin
      route_fabric_done = route_fabric_done | ram_route_done[i];
      route_fabric_rsp  = route_fabric_rsp | ram_route_rsp[i];
    end
  end

endmodule
