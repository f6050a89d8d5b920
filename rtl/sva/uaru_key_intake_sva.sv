// Assertions on the key intake credits and slot numbering.
// Reset is sampled by the clocked disable conditions as well as by the design's flops
/* verilator lint_off SYNCASYNCNET */
module uaru_key_intake_sva
  import uaru_pkg::*;
#(
    localparam int unsigned CreditW = $clog2(Latency + 2)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        s_key_axis_tvalid,
    input logic                        s_key_axis_tready,
    input logic                        capture_enable_s0,
    input logic                        output_intake_release,
    input slot_t                       intake_fabric_slot_s1,
    /* verilator lint_off UNUSEDSIGNAL */
    input lookup_key_t                 intake_route_key_s4,       // only its slot is checked
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        intake_csr_key_accepted,
    input logic                        intake_csr_bubble_forced,
    input logic                        init_done_q,
    input logic                        forced_q,
    input logic        [  CreditW-1:0] credit_count_q,
    input logic                        scrub_intake_request,
    input logic                        scrub_intake_force,
    input logic                        scrub_force_q,
    input logic                        switch_hit_s1,
    /* verilator lint_off UNUSEDSIGNAL */
    input maint_head_t                 fabric_ram_head,           // only mem is checked
    /* verilator lint_on UNUSEDSIGNAL */
    input maint_done_t                 intake_fabric_done,
    input logic        [AclTables-1:0] intake_csr_acl_version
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
  a_capture_is_ready :
  assert property (capture_enable_s0 == s_key_axis_tready);

  // FORCED BUBBLES
  a_forced_not_ready :
  assert property (forced_q |-> !s_key_axis_tready);
  a_forced_is_bubble :
  assert property (forced_q |=> intake_fabric_slot_s1.valid && !intake_fabric_slot_s1.key);

  // COUNTER PULSES
  // The CSR counters rely on each pulse trailing its slot by exactly one clock
  a_key_pulse :
  assert property (init_done_q |=> intake_csr_key_accepted == $past(
      s_key_axis_tvalid && s_key_axis_tready
  ));
  a_bubble_pulse :
  assert property (init_done_q |=> intake_csr_bubble_forced == $past(forced_q));

  // SLOT NUMBERING
  a_slot_every_cycle :
  assert property (init_done_q |=> intake_fabric_slot_s1.valid);
  a_slot_is_acceptance :
  assert property (init_done_q |=> intake_fabric_slot_s1.key == $past(
      s_key_axis_tvalid && s_key_axis_tready
  ));
  // The step checks restate how stage 1 counts, so the first slot is checked on its own
  a_numbering_start :
  assert property (intake_fabric_slot_s1.valid && !$past(
      intake_fabric_slot_s1.valid
  ) |-> intake_fabric_slot_s1.key_num == '0 && intake_fabric_slot_s1.seq == BubbleSeqW'(1));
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

  // SCRUB BUBBLES
  a_scrub_idle_is_bubble :
  assert property (init_done_q && scrub_intake_request && !s_key_axis_tvalid |=>
      intake_fabric_slot_s1.valid && !intake_fabric_slot_s1.key);
  a_scrub_force_held :
  assert property (scrub_intake_force && !forced_q && init_done_q |=> scrub_force_q || forced_q);
  a_scrub_force_forces :
  assert property (scrub_force_q && init_done_q |-> ##[0:8] forced_q);

  // ACL VERSION SWITCH
  a_switch_on_bubble :
  assert property (switch_hit_s1 |-> intake_fabric_slot_s1.valid && !intake_fabric_slot_s1.key &&
      fabric_ram_head.valid && fabric_ram_head.req.mem == MEM_ACL_VERSION);
  a_switch_done_next :
  assert property (switch_hit_s1 |=> intake_fabric_done.valid && intake_fabric_done.seq == $past(
      intake_fabric_slot_s1.seq
  ) && intake_fabric_done.key_num == $past(
      intake_fabric_slot_s1.key_num
  ));
  a_switch_once :
  assert property (intake_fabric_done.valid |-> !switch_hit_s1);
  a_switch_flips_one :
  assert property (intake_fabric_done.valid |-> $countones(
      intake_csr_acl_version ^ $past(intake_csr_acl_version)
  ) == 1);
  a_version_steady :
  assert property (!intake_fabric_done.valid |-> $stable(intake_csr_acl_version));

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
    .capture_enable_s0       (capture_enable_s0),
    .output_intake_release   (output_intake_release),
    .intake_fabric_slot_s1   (intake_fabric_slot_s1),
    .intake_route_key_s4     (intake_route_key_s4),
    .intake_csr_key_accepted (intake_csr_key_accepted),
    .intake_csr_bubble_forced(intake_csr_bubble_forced),
    .init_done_q             (init_done_q),
    .forced_q                (forced_q),
    .credit_count_q          (credit_count_q),
    .scrub_intake_request    (scrub_intake_request),
    .scrub_intake_force      (scrub_intake_force),
    .scrub_force_q           (scrub_force_q),
    .switch_hit_s1           (switch_hit_s1),
    .fabric_ram_head         (fabric_ram_head),
    .intake_fabric_done      (intake_fabric_done),
    .intake_csr_acl_version  (intake_csr_acl_version)
);
