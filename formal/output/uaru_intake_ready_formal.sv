// Formal harness that shows the key tready depends on no input in the same cycle.
module uaru_intake_ready_formal
  import uaru_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic probe,  // inputs of copy B differ from here on
    input logic s_key_axis_tvalid,
    input logic [KeyAxisW-1:0] s_key_axis_tdata,
    input logic s_key_axis_tlast,
    input profile_t [NumProfile-1:0] csr_intake_profile,
    input logic fabric_intake_init_done,
    input logic maint_intake_pending,
    input logic scrub_intake_force,
    input logic output_intake_release,
    input logic other_tvalid,
    input logic [KeyAxisW-1:0] other_tdata,
    input logic other_tlast,
    input profile_t [NumProfile-1:0] other_profile,
    input logic other_init_done,
    input logic other_pending,
    input logic other_force,
    input logic other_release
);

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  // The harness alone may use an initial value, to start the trace in reset
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // ---------------------------------------------------------------------------
  // TWO COPIES
  // ---------------------------------------------------------------------------
  // Copy B sees the same inputs as copy A until the probe cycle and any
  // inputs from then on.
  logic probed_q;
  logic ready_a;
  logic ready_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) probed_q <= 1'b0;
    else if (probe) probed_q <= 1'b1;
  end

  uaru_key_intake u_copy_a (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .s_key_axis_tvalid       (s_key_axis_tvalid),
      .s_key_axis_tready       (ready_a),
      .s_key_axis_tdata        (s_key_axis_tdata),
      .s_key_axis_tlast        (s_key_axis_tlast),
      .csr_intake_profile      (csr_intake_profile),
      .fabric_intake_init_done (fabric_intake_init_done),
      .maint_intake_pending    (maint_intake_pending),
      .scrub_intake_request    (1'b0),
      .scrub_intake_force      (scrub_intake_force),
      .output_intake_release   (output_intake_release),
      .intake_fabric_slot_s1   (),
      .intake_route_key_s4     (),
      .intake_csr_key_accepted (),
      .intake_csr_bubble_forced()
  );

  uaru_key_intake u_copy_b (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .s_key_axis_tvalid       ((probe || probed_q) ? other_tvalid : s_key_axis_tvalid),
      .s_key_axis_tready       (ready_b),
      .s_key_axis_tdata        ((probe || probed_q) ? other_tdata : s_key_axis_tdata),
      .s_key_axis_tlast        ((probe || probed_q) ? other_tlast : s_key_axis_tlast),
      .csr_intake_profile      ((probe || probed_q) ? other_profile : csr_intake_profile),
      .fabric_intake_init_done ((probe || probed_q) ? other_init_done : fabric_intake_init_done),
      .maint_intake_pending    ((probe || probed_q) ? other_pending : maint_intake_pending),
      .scrub_intake_request    (1'b0),
      .scrub_intake_force      ((probe || probed_q) ? other_force : scrub_intake_force),
      .output_intake_release   ((probe || probed_q) ? other_release : output_intake_release),
      .intake_fabric_slot_s1   (),
      .intake_route_key_s4     (),
      .intake_csr_key_accepted (),
      .intake_csr_bubble_forced()
  );

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // In the probe cycle only the inputs differ, so equal tready means no
  // combinational path from any input to tready.
  a_ready_no_input_path :
  assert property (@(posedge clk) !rst_n || probed_q || (ready_a == ready_b));

  // ---------------------------------------------------------------------------
  // INDUCTION INVARIANTS
  // ---------------------------------------------------------------------------
  h_same_state :
  assert property (@(posedge clk) !rst_n || probed_q ||
                   ((u_copy_a.credit_count_q == u_copy_b.credit_count_q) &&
                    (u_copy_a.init_done_q == u_copy_b.init_done_q) &&
                    (u_copy_a.phase_q == u_copy_b.phase_q) &&
                    (u_copy_a.pending_q == u_copy_b.pending_q) &&
                    (u_copy_a.forced_q == u_copy_b.forced_q) &&
                    (u_copy_a.scrub_force_q == u_copy_b.scrub_force_q)));

  // ---------------------------------------------------------------------------
  // COVER
  // ---------------------------------------------------------------------------
  // The probe lands in a cycle where B's inputs change its next tready
  c_probe_differs :
  cover property (@(posedge clk) rst_n && probed_q && (ready_a != ready_b));

endmodule
