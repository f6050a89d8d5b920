// Long-prefix table: IPv6 /65 to /127 routes compared in flops, with a golden copy in SRAM.
module uaru_long_prefix
  import uaru_pkg::*;
  import uaru_trie_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    // The flow hash, tag and packet length ride with the trie walk
    /* verilator lint_off UNUSEDSIGNAL */
    input  lookup_key_t  intake_lp_key_s4,
    /* verilator lint_on UNUSEDSIGNAL */
    input  maint_head_t  fabric_ram_head,
    input  init_bus_t    fabric_ram_init,
    output maint_done_t  lp_fabric_done,
    output maint_rsp_t   lp_fabric_rsp,
    output ecc_event_t   lp_fabric_ecc          [2],  // golden copy, compare array
    output logic         repair_fabric_req_valid,
    output maint_req_t   repair_fabric_req,
    input  logic         fabric_repair_req_ready,
    input  maint_perf_t  fabric_req_perf,
    input  maint_rsp_t   fabric_req_rsp,
    output logic         repair_intake_pending,
    output logic         lp_result_valid_s39,
    output table_match_t lp_result_match_s39
);

  localparam int unsigned Entries = LongPrefixEntries;
  localparam int unsigned CheckW = ecc_check_bits(LongPrefixW);
  localparam int unsigned LengthW = 7;
  localparam int unsigned StageIn = StageIntakeOut;  // 4
  localparam int unsigned StageSample = StageLongPrefix;  // 6, access and entry sample
  localparam int unsigned StageCompare = StageSample + 1;  // 7, compare and select input
  localparam int unsigned SelectStages = ($clog2(Entries) + 1) / 2;
  localparam int unsigned StageOut = StageRouteResult;  // 39

  if (StageSample <= StageIn + 1) begin : gen_bad_stage
    $error("long-prefix access stage must follow the stage after the intake");
  end

  typedef struct packed {
    slot_t            slot;
    logic             lookup;  // IPv6 key with route lookup enabled
    logic [VrfW-1:0]  vrf;
    logic [AddrW-1:0] addr;
  } lp_key_t;

  // ---------------------------------------------------------------------------
  // KEY
  // ---------------------------------------------------------------------------
  lp_key_t key_s4;
  logic    key_valid_q[StageIn+1:StageCompare];
  lp_key_t key_q      [StageIn+1:StageCompare];
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t   slot_s6;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_t   slot_s5;
  logic    lookup_s6;
  logic    lookup_s7;

  always_comb begin
    key_s4.slot = intake_lp_key_s4.slot;
    key_s4.lookup = intake_lp_key_s4.slot.valid && intake_lp_key_s4.slot.key
        && intake_lp_key_s4.route_enable && (intake_lp_key_s4.family == FAMILY_IPV6);
    key_s4.vrf = intake_lp_key_s4.vrf;
    key_s4.addr = intake_lp_key_s4.dst_addr;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = StageIn + 1; s <= StageCompare; s++) key_valid_q[s] <= 1'b0;
    end else begin
      if (key_s4.slot.valid || key_valid_q[StageIn+1]) begin
        key_valid_q[StageIn+1] <= key_s4.slot.valid;
      end
      for (int s = StageIn + 2; s <= StageCompare; s++) begin
        if (key_valid_q[s-1] || key_valid_q[s]) key_valid_q[s] <= key_valid_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (key_s4.slot.valid) key_q[StageIn+1] <= key_s4;
    for (int s = StageIn + 2; s <= StageCompare; s++) begin
      if (key_valid_q[s-1]) key_q[s] <= key_q[s-1];
    end
  end

  // Both copies decide their maintenance access a stage ahead
  always_comb begin
    slot_s5       = key_q[StageSample-1].slot;
    slot_s5.valid = key_valid_q[StageSample-1];
    slot_s6       = key_q[StageSample].slot;
    slot_s6.valid = key_valid_q[StageSample];
  end

  assign lookup_s6 = key_valid_q[StageSample] && key_q[StageSample].lookup;
  assign lookup_s7 = key_valid_q[StageCompare] && key_q[StageCompare].lookup;

  // ---------------------------------------------------------------------------
  // GOLDEN COPY
  // ---------------------------------------------------------------------------
  maint_done_t                   golden_lp_done;
  maint_rsp_t                    golden_lp_rsp;
  logic                          golden_entry_write;
  logic                          golden_entry_write_route;
  // Keys never read the golden copy
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [LongPrefixW-1:0] golden_unused_data;
  logic                          golden_unused_err;
  /* verilator lint_on UNUSEDSIGNAL */

  uaru_ecc_ram #(
      .MemId(MEM_LP_GOLDEN),
      .Depth(Entries),
      .DataW(LongPrefixW)
  ) u_golden_ram (
      .clk                 (clk),
      .rst_n               (rst_n),
      .slot_sm1            (slot_s5),
      .lookup_ram_rd_en_sm1(1'b0),
      .lookup_ram_addr_sm1 ('0),
      .ram_lookup_data_s2  (golden_unused_data),
      .ram_lookup_err_s2   (golden_unused_err),
      .fabric_ram_head     (fabric_ram_head),
      .ram_fabric_done     (golden_lp_done),
      .ram_fabric_rsp      (golden_lp_rsp),
      .fabric_ram_init     (fabric_ram_init),
      .ram_fabric_ecc      (lp_fabric_ecc[0])
  );

  // The head stays up in the cycle after its access, so a done names it
  assign golden_entry_write = golden_lp_done.valid && fabric_ram_head.valid
      && fabric_ram_head.req.write;
  assign golden_entry_write_route = golden_entry_write
      && (fabric_ram_head.req.requester == REQ_ROUTE);

  // ---------------------------------------------------------------------------
  // COMPARE ARRAY
  // ---------------------------------------------------------------------------
  maint_done_t                      array_lp_done;
  maint_rsp_t                       array_lp_rsp;
  ecc_event_t                       array_maint_ecc;
  ecc_event_t                       repair_lookup_ecc;
  logic                             array_entry_write;
  logic        [LongPrefixIdxW-1:0] array_entry_write_index;
  logic                             array_entry_write_route;
  logic                             repair_array_write_void;
  logic        [       Entries-1:0] array_match_s7;
  logic        [       LengthW-1:0] array_length_s7         [Entries];
  route_res_t                       array_result_s7         [Entries];
  logic        [       Entries-1:0] array_err_s7;
  logic        [       Entries-1:0] array_uncorr_s7;
  logic        [        CheckW-1:0] array_syndrome_s7       [Entries];

  uaru_long_prefix_array u_array (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slot_s5                 (slot_s5),
      .lookup_array_valid_s6   (lookup_s6),
      .lookup_array_vrf_s7     (key_q[StageCompare].vrf),
      .lookup_array_addr_s7    (key_q[StageCompare].addr),
      .fabric_ram_head         (fabric_ram_head),
      .fabric_ram_init         (fabric_ram_init),
      .repair_array_write_void (repair_array_write_void),
      .array_fabric_done       (array_lp_done),
      .array_fabric_rsp        (array_lp_rsp),
      .array_fabric_ecc        (array_maint_ecc),
      .array_entry_write       (array_entry_write),
      .array_entry_write_index (array_entry_write_index),
      .array_entry_write_route (array_entry_write_route),
      .array_lookup_match_s7   (array_match_s7),
      .array_lookup_length_s7  (array_length_s7),
      .array_lookup_result_s7  (array_result_s7),
      .array_lookup_err_s7     (array_err_s7),
      .array_lookup_uncorr_s7  (array_uncorr_s7),
      .array_lookup_syndrome_s7(array_syndrome_s7)
  );

  // A maintenance read and a key never meet at the access stage, so the two
  // event sources never fire together.
  assign lp_fabric_ecc[1] = array_maint_ecc | repair_lookup_ecc;

  assign lp_fabric_done = golden_lp_done | array_lp_done;
  assign lp_fabric_rsp = golden_lp_rsp | array_lp_rsp;

  // ---------------------------------------------------------------------------
  // REPAIR
  // ---------------------------------------------------------------------------
  uaru_long_prefix_repair u_repair (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .array_repair_valid_s7   (lookup_s7),
      .array_repair_err_s7     (array_err_s7),
      .array_repair_uncorr_s7  (array_uncorr_s7),
      .array_repair_syndrome_s7(array_syndrome_s7),
      .repair_fabric_ecc       (repair_lookup_ecc),
      .array_entry_write       (array_entry_write),
      .array_entry_write_index (array_entry_write_index),
      .array_entry_write_route (array_entry_write_route),
      .golden_entry_write      (golden_entry_write),
      .golden_entry_write_index(LongPrefixIdxW'(fabric_ram_head.req.addr)),
      .golden_entry_write_route(golden_entry_write_route),
      .repair_array_write_void (repair_array_write_void),
      .repair_fabric_req_valid (repair_fabric_req_valid),
      .repair_fabric_req       (repair_fabric_req),
      .fabric_repair_req_ready (fabric_repair_req_ready),
      .fabric_req_perf         (fabric_req_perf),
      .fabric_req_rsp          (fabric_req_rsp),
      .repair_intake_pending   (repair_intake_pending)
  );

  // ---------------------------------------------------------------------------
  // LONGEST MATCH
  // ---------------------------------------------------------------------------
  logic         select_valid;
  table_match_t select_match;

  uaru_long_prefix_select u_select (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .array_select_valid_s0 (lookup_s7),
      .array_select_match_s0 (array_match_s7),
      .array_select_length_s0(array_length_s7),
      .array_select_result_s0(array_result_s7),
      .array_select_error_s0 (|array_uncorr_s7),
      .select_lp_valid_out   (select_valid),
      .select_lp_match_out   (select_match)
  );

  uaru_match_delay #(
      .Depth(StageOut - StageCompare - SelectStages)
  ) u_delay (
      .clk                  (clk),
      .rst_n                (rst_n),
      .match_delay_valid_in (select_valid),
      .match_delay_match_in (select_match),
      .delay_match_valid_out(lp_result_valid_s39),
      .delay_match_match_out(lp_result_match_s39)
  );

endmodule
