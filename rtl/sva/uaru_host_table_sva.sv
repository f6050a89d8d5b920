// Assertions for the host table.
/* verilator lint_off SYNCASYNCNET */
module uaru_host_table_sva
  import uaru_pkg::*;
  import uaru_trie_pkg::*;
(
    // A checker watches only some fields of the records it is given
    /* verilator lint_off UNUSEDSIGNAL */
    input logic         clk,
    input logic         rst_n,
    input lookup_key_t  intake_host_key_s4,
    input maint_done_t  bank_host_done       [HostBanks],
    input logic         lookup_s9,
    input slot_t        slot_s9,
    input logic         bucket_valid_s9,
    input logic         host_result_valid_s39,
    input table_match_t host_result_match_s39
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Delay = StageRouteResult - StageIntakeOut;
  localparam int unsigned WarmW = $clog2(Delay + 1);

  logic [    WarmW-1:0] warm;
  logic                 sent       [Delay];
  logic [HostBanks-1:0] done_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) warm <= '0;
    else if (warm != WarmW'(Delay)) warm <= warm + WarmW'(1);
  end

  always_ff @(posedge clk) begin
    sent[0] <= intake_host_key_s4.slot.valid && intake_host_key_s4.slot.key
        && intake_host_key_s4.route_enable;
    for (int i = 1; i < Delay; i++) sent[i] <= sent[i-1];
  end

  always_comb begin
    for (int i = 0; i < HostBanks; i++) done_valid[i] = bank_host_done[i].valid;
  end

  // BANKS
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(done_valid));

  assert property (@(posedge clk) disable iff (!rst_n) lookup_s9 |-> slot_s9.valid && slot_s9.key);

  // The bucket presented with a lookup is its own
  assert property (@(posedge clk) disable iff (!rst_n) lookup_s9 == bucket_valid_s9);

  // MATCH
  assert property (@(posedge clk) disable iff (!rst_n)
    warm == WarmW'(Delay) |-> host_result_valid_s39 == sent[Delay-1]);

  assert property (@(posedge clk) disable iff (!rst_n)
    host_result_valid_s39 && host_result_match_s39.error |-> !host_result_match_s39.hit);

  assert property (@(posedge clk) disable iff (!rst_n)
    host_result_valid_s39 && host_result_match_s39.hit
      |-> host_result_match_s39.length == PrefixLenW'(Ipv4W)
      || host_result_match_s39.length == PrefixLenW'(AddrW));

endmodule

bind uaru_host_table uaru_host_table_sva u_uaru_host_table_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .intake_host_key_s4   (intake_host_key_s4),
    .bank_host_done       (bank_host_done),
    .lookup_s9            (lookup_s9),
    .slot_s9              (slot_s9),
    .bucket_valid_s9      (bucket_valid_q[StageAddr]),
    .host_result_valid_s39(host_result_valid_s39),
    .host_result_match_s39(host_result_match_s39)
);
