// Assertions for the long-prefix table and its repair requester.
/* verilator lint_off SYNCASYNCNET */
module uaru_long_prefix_sva
  import uaru_pkg::*;
  import uaru_trie_pkg::*;
(
    // A checker watches only some fields of the records it is given
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                              clk,
    input logic                              rst_n,
    input lookup_key_t                       intake_lp_key_s4,
    input slot_t                             slot_s6,
    input maint_head_t                       fabric_ram_head,
    input maint_done_t                       golden_lp_done,
    input logic                              array_entry_write,
    input logic         [LongPrefixIdxW-1:0] array_entry_write_index,
    input maint_done_t                       array_lp_done,
    input ecc_event_t                        array_maint_ecc,
    input ecc_event_t                        repair_lookup_ecc,
    input logic                              repair_fabric_req_valid,
    input maint_req_t                        repair_fabric_req,
    input logic                              fabric_repair_req_ready,
    input logic                              repair_intake_pending,
    input logic                              lp_result_valid_s39,
    input table_match_t                      lp_result_match_s39
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Delay = StageRouteResult - StageIntakeOut;
  localparam int unsigned WarmW = $clog2(Delay + 1);

  logic [WarmW-1:0] warm;
  logic             sent [Delay];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) warm <= '0;
    else if (warm != WarmW'(Delay)) warm <= warm + WarmW'(1);
  end

  always_ff @(posedge clk) begin
    sent[0] <= intake_lp_key_s4.slot.valid && intake_lp_key_s4.slot.key
        && intake_lp_key_s4.route_enable && (intake_lp_key_s4.family == FAMILY_IPV6);
    for (int i = 1; i < Delay; i++) sent[i] <= sent[i-1];
  end

  // MAINTENANCE
  assert property (@(posedge clk) disable iff (!rst_n)
    !(golden_lp_done.valid && array_lp_done.valid));

  assert property (@(posedge clk) disable iff (!rst_n)
    !(array_maint_ecc.valid && repair_lookup_ecc.valid));

  // REPAIR REQUESTS
  assert property (@(posedge clk) disable iff (!rst_n)
    repair_fabric_req_valid && !fabric_repair_req_ready
      |=> repair_fabric_req_valid && $stable(
      repair_fabric_req
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
    repair_fabric_req_valid |-> repair_intake_pending);

  assert property (@(posedge clk) disable iff (!rst_n)
    repair_fabric_req_valid |-> repair_fabric_req.requester == REQ_REPAIR
      && !repair_fabric_req.raw && !repair_fabric_req.commit
      && (repair_fabric_req.write ? repair_fabric_req.mem == MEM_LP_ARRAY
                                  : repair_fabric_req.mem == MEM_LP_GOLDEN)
      && repair_fabric_req.addr < MaintAddrW'(LongPrefixEntries));

  // A read is answered before the write is posted
  assert property (@(posedge clk) disable iff (!rst_n)
    repair_fabric_req_valid && fabric_repair_req_ready && !repair_fabric_req.write
      |=> !repair_fabric_req_valid);

  // REPAIR AGAINST COMMAND WRITES
  // Kept from the performed accesses at the head. A golden access shows its
  // done the cycle after, and an array write lands while its head is still up.
  logic                         golden_write;
  logic                         golden_read_repair;
  logic                         array_write_head;
  logic [   LongPrefixIdxW-1:0] golden_index;
  logic [LongPrefixEntries-1:0] command_marked;
  logic [   LongPrefixIdxW-1:0] repair_read_index;
  logic                         repair_read_stale;

  assign golden_write = golden_lp_done.valid && fabric_ram_head.valid && fabric_ram_head.req.write;
  assign golden_read_repair = golden_lp_done.valid && fabric_ram_head.valid
      && !fabric_ram_head.req.write && (fabric_ram_head.req.requester == REQ_REPAIR);
  assign golden_index = LongPrefixIdxW'(fabric_ram_head.req.addr);
  assign array_write_head = array_entry_write && fabric_ram_head.valid
      && (fabric_ram_head.req.mem == MEM_LP_ARRAY);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_marked <= '0;
    end else begin
      if (golden_write && (fabric_ram_head.req.requester == REQ_ROUTE)) begin
        command_marked[golden_index] <= 1'b1;
      end
      if (array_write_head && (fabric_ram_head.req.requester == REQ_ROUTE)) begin
        command_marked[array_entry_write_index] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_read_stale <= 1'b0;
    end else if (golden_read_repair) begin
      repair_read_stale <= 1'b0;
    end else if ((golden_write && (golden_index == repair_read_index))
        || (array_entry_write && (array_entry_write_index == repair_read_index))) begin
      repair_read_stale <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (golden_read_repair) repair_read_index <= golden_index;
  end

  // A repair write never lands in an entry between a command's golden write
  // and its array write
  assert property (@(posedge clk) disable iff (!rst_n)
    array_write_head && (fabric_ram_head.req.requester == REQ_REPAIR)
      |-> !command_marked[array_entry_write_index]);

  // nor after either copy was written since its golden read
  assert property (@(posedge clk) disable iff (!rst_n)
    array_write_head && (fabric_ram_head.req.requester == REQ_REPAIR)
      |-> !repair_read_stale && (array_entry_write_index == repair_read_index));

  // MATCH
  assert property (@(posedge clk) disable iff (!rst_n)
    warm == WarmW'(Delay) |-> lp_result_valid_s39 == sent[Delay-1]);

  assert property (@(posedge clk) disable iff (!rst_n)
    lp_result_valid_s39 && lp_result_match_s39.hit
      |-> lp_result_match_s39.length > 8'd64 && lp_result_match_s39.length < 8'd128);

endmodule

bind uaru_long_prefix uaru_long_prefix_sva u_uaru_long_prefix_sva (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .intake_lp_key_s4       (intake_lp_key_s4),
    .slot_s6                (slot_s6),
    .fabric_ram_head        (fabric_ram_head),
    .golden_lp_done         (golden_lp_done),
    .array_entry_write      (array_entry_write),
    .array_entry_write_index(array_entry_write_index),
    .array_lp_done          (array_lp_done),
    .array_maint_ecc        (array_maint_ecc),
    .repair_lookup_ecc      (repair_lookup_ecc),
    .repair_fabric_req_valid(repair_fabric_req_valid),
    .repair_fabric_req      (repair_fabric_req),
    .fabric_repair_req_ready(fabric_repair_req_ready),
    .repair_intake_pending  (repair_intake_pending),
    .lp_result_valid_s39    (lp_result_valid_s39),
    .lp_result_match_s39    (lp_result_match_s39)
);
