// Key intake and result output joined by a delay line in place of stages 4 to 53.
module uaru_front_harness
  import uaru_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    s_key_axis_tvalid,
    output logic                                    s_key_axis_tready,
    input  logic  [                   KeyAxisW-1:0] s_key_axis_tdata,
    input  logic                                    s_key_axis_tlast,
    input  logic  [NumProfile*$bits(profile_t)-1:0] profile_flat,
    input  logic                                    fabric_intake_init_done,
    input  logic                                    maint_intake_pending,
    output logic                                    m_result_axis_tvalid,
    input  logic                                    m_result_axis_tready,
    output logic  [                ResultAxisW-1:0] m_result_axis_tdata,
    output logic                                    m_result_axis_tlast,
    output slot_t                                   intake_fabric_slot_s1,
    output slot_t                                   delay_slot_s53,
    output logic                                    intake_csr_key_accepted,
    output logic                                    intake_csr_bubble_forced,
    output logic                                    result_sent_q
);

  localparam int unsigned DelayDepth = StageResult - StageIntakeOut;

  profile_t [NumProfile-1:0] profile;
  lookup_key_t intake_route_key_s4;
  acl_key_t intake_acl_key_s4;
  maint_done_t intake_fabric_done;
  logic [AclTables-1:0] intake_csr_acl_version;
  lookup_key_t delay_q[DelayDepth];
  logic output_intake_release;
  logic output_csr_result_sent;
  logic valid_s53;
  result_t result_s53;

  for (genvar i = 0; i < NumProfile; i++) begin : g_profile
    assign profile[i] = profile_t'(profile_flat[i*$bits(profile_t)+:$bits(profile_t)]);
  end

  uaru_key_intake u_intake (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .s_key_axis_tvalid       (s_key_axis_tvalid),
      .s_key_axis_tready       (s_key_axis_tready),
      .s_key_axis_tdata        (s_key_axis_tdata),
      .s_key_axis_tlast        (s_key_axis_tlast),
      .csr_intake_profile      (profile),
      .fabric_intake_init_done (fabric_intake_init_done),
      .maint_intake_pending    (maint_intake_pending),
      .scrub_intake_request    (1'b0),
      .scrub_intake_force      (1'b0),
      .output_intake_release   (output_intake_release),
      .fabric_ram_head         ('0),
      .intake_fabric_done      (intake_fabric_done),
      .intake_fabric_slot_s1   (intake_fabric_slot_s1),
      .intake_route_key_s4     (intake_route_key_s4),
      .intake_acl_key_s4       (intake_acl_key_s4),
      .intake_csr_acl_version  (intake_csr_acl_version),
      .intake_csr_key_accepted (intake_csr_key_accepted),
      .intake_csr_bubble_forced(intake_csr_bubble_forced)
  );

  // Stages 4 to 53 in place of the route lookup and the next-hop unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < DelayDepth; i++) delay_q[i].slot.valid <= 1'b0;
    end else begin
      delay_q[0] <= intake_route_key_s4;
      for (int i = 1; i < DelayDepth; i++) delay_q[i] <= delay_q[i-1];
    end
  end

  // The intake fields are packed into the result where the test can see them
  always_comb begin
    valid_s53 = delay_q[DelayDepth-1].slot.valid && delay_q[DelayDepth-1].slot.key;
    result_s53 = '0;
    result_s53.tag = delay_q[DelayDepth-1].tag;
    result_s53.flow_hash = delay_q[DelayDepth-1].flow_hash;
    result_s53.next_hop = delay_q[DelayDepth-1].pkt_len;
    result_s53.egress_port = delay_q[DelayDepth-1].vrf;
    result_s53.rewrite_idx = delay_q[DelayDepth-1].dst_addr[15:0];
    result_s53.match_len = delay_q[DelayDepth-1].dst_addr[23:16];
    result_s53.drop = delay_q[DelayDepth-1].route_enable;
    result_s53.punt = delay_q[DelayDepth-1].family;
    delay_slot_s53 = delay_q[DelayDepth-1].slot;
  end

  uaru_result_out u_result_out (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .nexthop_output_valid_s53 (valid_s53),
      .nexthop_output_result_s53(result_s53),
      .m_result_axis_tvalid     (m_result_axis_tvalid),
      .m_result_axis_tready     (m_result_axis_tready),
      .m_result_axis_tdata      (m_result_axis_tdata),
      .m_result_axis_tlast      (m_result_axis_tlast),
      .output_intake_release    (output_intake_release),
      .output_csr_result_sent   (output_csr_result_sent)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) result_sent_q <= 1'b0;
    else result_sent_q <= output_csr_result_sent;
  end

endmodule

// The top-level result path checker, bound to the harness ports instead
bind uaru_front_harness uaru_result_path_sva u_result_path_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_key_axis_tvalid   (s_key_axis_tvalid),
    .s_key_axis_tready   (s_key_axis_tready),
    .s_key_axis_tdata    (s_key_axis_tdata),
    .m_result_axis_tvalid(m_result_axis_tvalid),
    .m_result_axis_tready(m_result_axis_tready),
    .m_result_axis_tdata (m_result_axis_tdata),
    .credit_count_q      (u_intake.credit_count_q)
);
