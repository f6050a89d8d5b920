// Key intake: credits, maintenance bubbles, profile, VRF and flow hash.
module uaru_key_intake
  import uaru_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic s_key_axis_tvalid,
    output logic s_key_axis_tready,
    input logic [KeyAxisW-1:0] s_key_axis_tdata,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic s_key_axis_tlast,  // every beat is one key
    /* verilator lint_on UNUSEDSIGNAL */
    input profile_t csr_intake_profile[NumProfile],
    input logic fabric_intake_init_done,
    input logic maint_intake_pending,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic scrub_intake_request,  // every idle cycle already leaves as a bubble
    /* verilator lint_on UNUSEDSIGNAL */
    input logic scrub_intake_force,
    input logic output_intake_release,
    output slot_t intake_fabric_slot_s1,
    output lookup_key_t intake_route_key_s4,
    output logic intake_csr_key_accepted,
    output logic intake_csr_bubble_forced
);

  localparam int unsigned CreditW = $clog2(Latency + 2);
  localparam int unsigned PhaseW = 3;
  localparam logic [PhaseW-1:0] PhaseBeforeBubble = 3'd6;

  typedef struct packed {
    logic [TagW-1:0]    tag;
    family_e            family;
    logic [VrfW-1:0]    vrf;
    logic [AddrW-1:0]   dst_addr;
    logic [PktLenW-1:0] pkt_len;
    logic               route_enable;
  } carry_t;

  // Reserved bits, DSCP and TCP flags are for the ACL lookup
  /* verilator lint_off UNUSEDSIGNAL */
  key_t key_s0;
  /* verilator lint_on UNUSEDSIGNAL */
  logic accept_s0;
  logic bubble_s0;

  assign key_s0 = key_t'(s_key_axis_tdata);
  assign accept_s0 = s_key_axis_tvalid && s_key_axis_tready;

  // ---------------------------------------------------------------------------
  // INIT, PHASE AND PENDING
  // ---------------------------------------------------------------------------
  logic init_done_q;
  logic init_done_next;
  logic [PhaseW-1:0] phase_q;
  logic pending_q;
  logic forced_q;
  logic forced_next;

  assign init_done_next = init_done_q || fabric_intake_init_done;
  // A starving scrub access takes the next slot, whatever the phase
  assign forced_next = init_done_q && (((phase_q == PhaseBeforeBubble) && pending_q) ||
      scrub_intake_force);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_done_q <= 1'b0;
    else if (fabric_intake_init_done) init_done_q <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase_q <= '0;
    else if (init_done_q) phase_q <= phase_q + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending_q <= 1'b0;
    else if (init_done_q) pending_q <= maint_intake_pending;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) forced_q <= 1'b0;
    else if (forced_next || forced_q) forced_q <= forced_next;
  end

  // ---------------------------------------------------------------------------
  // CREDITS
  // ---------------------------------------------------------------------------
  // The ready register looks one cycle ahead, so a key accepted next cycle
  // may find up to Latency results ahead of it, one of which can leave in that
  // same cycle. That is still few enough for its result to leave exactly
  // Latency clocks later.
  logic [CreditW-1:0] credit_count_q;
  logic [CreditW-1:0] credit_count_next;
  logic ready_next;

  always_comb begin
    credit_count_next = credit_count_q;
    if (accept_s0 && !output_intake_release) credit_count_next = credit_count_q + 1'b1;
    if (!accept_s0 && output_intake_release) credit_count_next = credit_count_q - 1'b1;
  end

  assign ready_next = init_done_next && (credit_count_next <= CreditW'(Latency)) && !forced_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) credit_count_q <= '0;
    else if (accept_s0 || output_intake_release) credit_count_q <= credit_count_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s_key_axis_tready <= 1'b0;
    else if (init_done_next) s_key_axis_tready <= ready_next;
  end

  // ---------------------------------------------------------------------------
  // NUMBERING
  // ---------------------------------------------------------------------------
  // A key's slot carries the seq that the next bubble will take.
  logic [KeyNumW-1:0] key_count_q;
  logic [BubbleSeqW-1:0] bubble_seq_q;

  assign bubble_s0 = init_done_q && !accept_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) key_count_q <= '0;
    else if (accept_s0) key_count_q <= key_count_q + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bubble_seq_q <= BubbleSeqW'(1);
    else if (bubble_s0) bubble_seq_q <= bubble_seq_q + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // SLOT PIPELINE
  // ---------------------------------------------------------------------------
  logic  valid_s1;
  logic  valid_s2;
  logic  valid_s3;
  logic  valid_s4;
  slot_t slot_s1;
  slot_t slot_s2;
  slot_t slot_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      if (init_done_q) valid_s1 <= 1'b1;
      if (valid_s1 || valid_s2) valid_s2 <= valid_s1;
      if (valid_s2 || valid_s3) valid_s3 <= valid_s2;
      if (valid_s3 || valid_s4) valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (init_done_q)
      slot_s1 <= '{valid: 1'b1, key: accept_s0, seq: bubble_seq_q, key_num: key_count_q};
  end

  always_ff @(posedge clk) begin
    if (valid_s1) slot_s2 <= slot_s1;
  end

  always_ff @(posedge clk) begin
    if (valid_s2) slot_s3 <= slot_s2;
  end

  always_comb begin
    intake_fabric_slot_s1 = slot_s1;
    intake_fabric_slot_s1.valid = valid_s1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_csr_key_accepted  <= 1'b0;
      intake_csr_bubble_forced <= 1'b0;
    end else if (init_done_q) begin
      intake_csr_key_accepted  <= accept_s0;
      intake_csr_bubble_forced <= forced_q;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 0: CAPTURE
  // ---------------------------------------------------------------------------
  logic [TagW-1:0] tag_s1;
  logic [ClassW-1:0] class_s1;
  family_e family_s1;
  logic [VrfW-1:0] key_vrf_s1;
  logic [PktLenW-1:0] pkt_len_s1;
  logic [AddrW-1:0] src_addr_s1;
  logic [AddrW-1:0] dst_addr_s1;
  logic [ProtoW-1:0] proto_s1;
  logic [PortW-1:0] src_port_s1;
  logic [PortW-1:0] dst_port_s1;

  always_ff @(posedge clk) begin
    if (accept_s0) begin
      tag_s1 <= key_s0.tag;
      class_s1 <= key_s0.ingress_class;
      family_s1 <= key_s0.family;
      key_vrf_s1 <= key_s0.vrf;
      pkt_len_s1 <= key_s0.pkt_len;
      src_addr_s1 <= key_s0.src_addr;
      dst_addr_s1 <= key_s0.dst_addr;
      proto_s1 <= key_s0.proto;
      src_port_s1 <= key_s0.src_port;
      dst_port_s1 <= key_s0.dst_port;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 1: PROFILE AND VRF
  // ---------------------------------------------------------------------------
  // ACL fields of the profile are for the ACL lookup
  /* verilator lint_off UNUSEDSIGNAL */
  profile_t profile_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  carry_t carry_s1;
  carry_t carry_s2;
  carry_t carry_s3;
  logic key_s1;
  logic [HashW-1:0] hash_s3;

  assign key_s1 = valid_s1 && slot_s1.key;
  assign profile_s1 = csr_intake_profile[class_s1];

  always_comb begin
    carry_s1.tag = tag_s1;
    carry_s1.family = family_s1;
    carry_s1.vrf = profile_s1.vrf_override ? profile_s1.vrf : key_vrf_s1;
    carry_s1.dst_addr = dst_addr_s1;
    carry_s1.pkt_len = pkt_len_s1;
    carry_s1.route_enable = profile_s1.route_enable;
  end

  uaru_crc32 u_crc32 (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .intake_crc_valid_s1   (key_s1),
      .intake_crc_family_s1  (family_s1),
      .intake_crc_src_addr_s1(src_addr_s1),
      .intake_crc_dst_addr_s1(dst_addr_s1),
      .intake_crc_proto_s1   (proto_s1),
      .intake_crc_src_port_s1(src_port_s1),
      .intake_crc_dst_port_s1(dst_port_s1),
      .crc_intake_hash_s3    (hash_s3)
  );

  always_ff @(posedge clk) begin
    if (key_s1) carry_s2 <= carry_s1;
  end

  always_ff @(posedge clk) begin
    if (valid_s2) carry_s3 <= carry_s2;
  end

  // ---------------------------------------------------------------------------
  // STAGE 3: LOOKUP KEY
  // ---------------------------------------------------------------------------
  lookup_key_t key_s3;
  lookup_key_t key_s4;

  always_comb begin
    key_s3.slot = slot_s3;
    key_s3.tag = carry_s3.tag;
    key_s3.family = carry_s3.family;
    key_s3.vrf = carry_s3.vrf;
    key_s3.dst_addr = carry_s3.dst_addr;
    key_s3.flow_hash = hash_s3;
    key_s3.pkt_len = carry_s3.pkt_len;
    key_s3.route_enable = carry_s3.route_enable;
  end

  always_ff @(posedge clk) begin
    if (valid_s3) key_s4 <= key_s3;
  end

  always_comb begin
    intake_route_key_s4 = key_s4;
    intake_route_key_s4.slot.valid = valid_s4;
  end

endmodule
