// Assertions on the key intake credits and slot numbering.
// Reset is sampled by the clocked disable conditions as well as by the design's flops
/* verilator lint_off SYNCASYNCNET */
module uaru_key_intake_sva
  import uaru_pkg::*;
#(
    localparam int unsigned CreditW = $clog2(Latency + 2)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_key_axis_tvalid,
    input logic                      s_key_axis_tready,
    input logic                      output_intake_release,
    input slot_t                     intake_fabric_slot_s1,
    /* verilator lint_off UNUSEDSIGNAL */
    input lookup_key_t               intake_route_key_s4,       // only its slot is checked
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      intake_csr_bubble_forced,
    input logic                      init_done_q,
    input logic                      forced_q,
    input logic        [CreditW-1:0] credit_count_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // CREDITS
  a_ready_needs_init :
  assert property (s_key_axis_tready |-> init_done_q);
  a_ready_needs_credit :
  assert property (s_key_axis_tready |-> credit_count_q <= CreditW'(Latency));
  a_credit_bound :
  assert property (credit_count_q <= CreditW'(Latency + 1));
  a_release_has_key :
  assert property (output_intake_release |-> credit_count_q != '0);

  // FORCED BUBBLES
  a_forced_not_ready :
  assert property (forced_q |-> !s_key_axis_tready);
  a_forced_is_bubble :
  assert property (forced_q |=> intake_fabric_slot_s1.valid && !intake_fabric_slot_s1.key);
  a_forced_pulse :
  assert property (forced_q |=> intake_csr_bubble_forced);

  // SLOT NUMBERING
  a_slot_every_cycle :
  assert property (init_done_q |=> intake_fabric_slot_s1.valid);
  a_slot_is_acceptance :
  assert property (init_done_q |=> intake_fabric_slot_s1.key == $past(
      s_key_axis_tvalid && s_key_axis_tready
  ));
  a_key_num_step :
  assert property (intake_fabric_slot_s1.valid && $past(
      intake_fabric_slot_s1.valid
  ) |-> intake_fabric_slot_s1.key_num == $past(
      intake_fabric_slot_s1.key_num
  ) + KeyNumW'($past(
      intake_fabric_slot_s1.key
  )));
  a_seq_step :
  assert property (intake_fabric_slot_s1.valid && $past(
      intake_fabric_slot_s1.valid
  ) |-> intake_fabric_slot_s1.seq == $past(
      intake_fabric_slot_s1.seq
  ) + BubbleSeqW'(!$past(
      intake_fabric_slot_s1.key
  )));
  a_slot_reaches_s4 :
  assert property (intake_route_key_s4.slot.valid |-> intake_route_key_s4.slot == $past(
      intake_fabric_slot_s1, 3
  ));

endmodule

bind uaru_key_intake uaru_key_intake_sva u_key_intake_sva (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .s_key_axis_tvalid       (s_key_axis_tvalid),
    .s_key_axis_tready       (s_key_axis_tready),
    .output_intake_release   (output_intake_release),
    .intake_fabric_slot_s1   (intake_fabric_slot_s1),
    .intake_route_key_s4     (intake_route_key_s4),
    .intake_csr_bubble_forced(intake_csr_bubble_forced),
    .init_done_q             (init_done_q),
    .forced_q                (forced_q),
    .credit_count_q          (credit_count_q)
);
