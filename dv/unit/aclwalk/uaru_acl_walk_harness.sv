// Key intake, memory fabric, ACL walker, ACL executor and table writer for the walker tests.
module uaru_acl_walk_harness
  import uaru_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    s_key_axis_tvalid,
    output logic                                    s_key_axis_tready,
    input  logic  [                   KeyAxisW-1:0] s_key_axis_tdata,
    input  logic  [NumProfile*$bits(profile_t)-1:0] profile_flat,
    input  logic                                    tb_intake_pending,
    input  logic                                    scrub_intake_request,
    input  logic                                    scrub_intake_force,
    input  logic                                    acl_start,
    input  logic  [               $bits(cmd_t)-1:0] acl_cmd,
    output logic                                    acl_done,
    output logic  [                            7:0] acl_status,
    output logic  [                   CplDataW-1:0] acl_data,
    input  logic                                    writer_start,
    input  logic  [               $bits(cmd_t)-1:0] writer_cmd,
    output logic                                    writer_done,
    output logic  [                            7:0] writer_status,
    output logic  [                   CplDataW-1:0] writer_data,
    output logic                                    init_done,
    output slot_t                                   intake_fabric_slot_s1,
    output logic                                    intake_csr_bubble_forced,
    output logic  [                  AclTables-1:0] acl_version,
    output logic  [      $bits(acl_walk_out_t)-1:0] walk_out,
    output logic  [        $bits(maint_perf_t)-1:0] perf,
    output logic                                    acl_req_valid,
    output logic                                    acl_req_ready,
    output logic  [         $bits(maint_req_t)-1:0] acl_req,
    output logic  [                  AclLevels-1:0] read_en,
    output logic  [     AclLevels*AclNodeAddrW-1:0] read_addr,
    output logic  [                  AclLevels-1:0] ecc_valid,
    output logic  [                  AclLevels-1:0] ecc_uncorr
);

  profile_t [NumProfile-1:0] profile;

  for (genvar i = 0; i < NumProfile; i++) begin : g_profile
    assign profile[i] = profile_t'(profile_flat[i*$bits(profile_t)+:$bits(profile_t)]);
  end

  // FABRIC
  logic          [NumRequester-1:0] req_fabric_valid;
  maint_req_t                       req_fabric_req           [   NumRequester];
  logic          [NumRequester-1:0] fabric_req_ready;
  maint_perf_t                      fabric_req_perf;
  maint_rsp_t                       fabric_req_rsp;
  logic          [  BubbleSeqW-1:0] fabric_req_retired_seq;
  logic                             fabric_intake_queue_busy;
  maint_head_t                      fabric_ram_head;
  init_bus_t                        fabric_ram_init;
  maint_done_t                      ram_fabric_done;
  maint_rsp_t                       ram_fabric_rsp;
  ecc_event_t                       ram_fabric_ecc           [     NumEccPort];
  logic                             host_fabric_req_valid;
  maint_req_t                       host_fabric_req;
  logic                             acl_fabric_req_valid;
  maint_req_t                       acl_fabric_req;
  maint_done_t                      intake_fabric_done;
  maint_done_t                      walk_fabric_done;
  maint_rsp_t                       walk_fabric_rsp;
  ecc_event_t                       walk_fabric_ecc          [AclWalkEccPorts];
  acl_walk_out_t                    walk_leaf_req_s32;
  lookup_key_t                      intake_route_key_s4;
  acl_key_t                         intake_acl_key_s4;
  logic                             output_intake_release;
  logic                             intake_csr_key_accepted;
  logic          [            63:0] errlog_entry;
  logic          [            31:0] errlog_status;
  logic          [            31:0] ecc_corrected;
  logic          [            31:0] ecc_uncorrectable;
  logic                             irq_corrected;
  logic                             irq_uncorrectable;
  logic                             irq_overflow;
  logic          [            31:0] init_progress;
  logic                             writer_cpl_read_valid;
  logic          [  MaintDataW-1:0] writer_cpl_read_data;
  cmd_status_e                      acl_status_e;
  cmd_status_e                      writer_status_e;

  always_comb begin
    req_fabric_valid = '0;
    for (int i = 0; i < NumRequester; i++) req_fabric_req[i] = '0;
    req_fabric_valid[REQ_HOST] = host_fabric_req_valid;
    req_fabric_req[REQ_HOST] = host_fabric_req;
    req_fabric_valid[REQ_ACL] = acl_fabric_req_valid;
    req_fabric_req[REQ_ACL] = acl_fabric_req;
  end

  always_comb begin
    for (int i = 0; i < NumEccPort; i++) ram_fabric_ecc[i] = '0;
    for (int i = 0; i < AclWalkEccPorts; i++) ram_fabric_ecc[EccBaseAclWalk+i] = walk_fabric_ecc[i];
  end

  // The fabric retires bubbles at StageRetire, so the walker's slot is delayed to it
  localparam int unsigned RetireDelay = StageRetire - StageAclLane;

  slot_t retire_q[RetireDelay];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < RetireDelay; i++) retire_q[i].valid <= 1'b0;
    end else begin
      retire_q[0] <= walk_leaf_req_s32.key.slot;
      for (int i = 1; i < RetireDelay; i++) retire_q[i] <= retire_q[i-1];
    end
  end

  // RULE LANES
  // Stand-ins for the leaf matcher's lane memories, so that rule writes are
  // performed. Keys never read them here.
  maint_done_t lane_fabric_done[AclLanes];
  maint_rsp_t lane_fabric_rsp[AclLanes];
  ecc_event_t lane_fabric_ecc[AclLanes];
  logic [AclLaneWordW-1:0] lane_data[AclLanes];
  logic lane_err[AclLanes];
  maint_done_t lanes_done;
  maint_rsp_t lanes_rsp;

  for (genvar lane = 0; lane < AclLanes; lane++) begin : g_lane
    uaru_ecc_ram #(
        .MemId(acl_lane_mem(lane)),
        .Depth(AclRows),
        .DataW(AclLaneWordW)
    ) u_lane_ram (
        .clk                 (clk),
        .rst_n               (rst_n),
        .slot_sm1            (walk_leaf_req_s32.key.slot),
        .lookup_ram_rd_en_sm1(1'b0),
        .lookup_ram_addr_sm1 ('0),
        .ram_lookup_data_s2  (lane_data[lane]),
        .ram_lookup_err_s2   (lane_err[lane]),
        .fabric_ram_head     (fabric_ram_head),
        .ram_fabric_done     (lane_fabric_done[lane]),
        .ram_fabric_rsp      (lane_fabric_rsp[lane]),
        .fabric_ram_init     (fabric_ram_init),
        .ram_fabric_ecc      (lane_fabric_ecc[lane])
    );
  end

  always_comb begin
    lanes_done = '0;
    lanes_rsp  = '0;
    for (int lane = 0; lane < AclLanes; lane++) begin
      lanes_done = lanes_done | lane_fabric_done[lane];
      lanes_rsp  = lanes_rsp | lane_fabric_rsp[lane];
    end
  end

  assign ram_fabric_done = intake_fabric_done | walk_fabric_done | lanes_done;
  assign ram_fabric_rsp  = walk_fabric_rsp | lanes_rsp;

  uaru_fabric u_fabric (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .req_fabric_valid            (req_fabric_valid),
      .req_fabric_req              (req_fabric_req),
      .fabric_req_ready            (fabric_req_ready),
      .fabric_req_perf             (fabric_req_perf),
      .fabric_req_rsp              (fabric_req_rsp),
      .fabric_req_retired_seq      (fabric_req_retired_seq),
      .fabric_intake_queue_busy    (fabric_intake_queue_busy),
      .fabric_ram_head             (fabric_ram_head),
      .fabric_ram_init             (fabric_ram_init),
      .ram_fabric_done             (ram_fabric_done),
      .ram_fabric_rsp              (ram_fabric_rsp),
      .ram_fabric_ecc              (ram_fabric_ecc),
      .intake_fabric_slot_s1       (intake_fabric_slot_s1),
      .output_fabric_slot_retire   (retire_q[RetireDelay-1]),
      .update_fabric_ready         (1'b1),
      .fabric_init_done            (init_done),
      .fabric_csr_init_progress    (init_progress),
      .csr_fabric_errlog_pop       (1'b0),
      .csr_fabric_errlog_pop_sel   (ERRLOG_SHOWN),
      .csr_fabric_errlog_clear     (1'b0),
      .fabric_csr_errlog_entry     (errlog_entry),
      .fabric_csr_errlog_status    (errlog_status),
      .fabric_csr_ecc_corrected    (ecc_corrected),
      .fabric_csr_ecc_uncorrectable(ecc_uncorrectable),
      .fabric_csr_irq_corrected    (irq_corrected),
      .fabric_csr_irq_uncorrectable(irq_uncorrectable),
      .fabric_csr_irq_overflow     (irq_overflow)
  );

  // INTAKE
  // Credits come back when a key leaves the walker, so the intake never runs out.
  assign output_intake_release = walk_leaf_req_s32.key.slot.valid && walk_leaf_req_s32.key.slot.key;

  uaru_key_intake u_intake (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .s_key_axis_tvalid       (s_key_axis_tvalid),
      .s_key_axis_tready       (s_key_axis_tready),
      .s_key_axis_tdata        (s_key_axis_tdata),
      .s_key_axis_tlast        (1'b1),
      .csr_intake_profile      (profile),
      .fabric_intake_init_done (init_done),
      .maint_intake_pending    (tb_intake_pending || fabric_intake_queue_busy),
      .scrub_intake_request    (scrub_intake_request),
      .scrub_intake_force      (scrub_intake_force),
      .output_intake_release   (output_intake_release),
      .fabric_ram_head         (fabric_ram_head),
      .intake_fabric_done      (intake_fabric_done),
      .intake_fabric_slot_s1   (intake_fabric_slot_s1),
      .intake_route_key_s4     (intake_route_key_s4),
      .intake_acl_key_s4       (intake_acl_key_s4),
      .intake_csr_acl_version  (acl_version),
      .intake_csr_key_accepted (intake_csr_key_accepted),
      .intake_csr_bubble_forced(intake_csr_bubble_forced)
  );

  // WALKER
  uaru_acl_walk u_acl_walk (
      .clk              (clk),
      .rst_n            (rst_n),
      .intake_acl_key_s4(intake_acl_key_s4),
      .fabric_ram_head  (fabric_ram_head),
      .fabric_ram_init  (fabric_ram_init),
      .walk_fabric_done (walk_fabric_done),
      .walk_fabric_rsp  (walk_fabric_rsp),
      .walk_fabric_ecc  (walk_fabric_ecc),
      .walk_leaf_req_s32(walk_leaf_req_s32)
  );

  // EXECUTORS
  uaru_acl_cmd u_acl_cmd (
      .clk                 (clk),
      .rst_n               (rst_n),
      .host_acl_start      (acl_start),
      .host_acl_cmd        (cmd_t'(acl_cmd)),
      .acl_host_done       (acl_done),
      .acl_host_status     (acl_status_e),
      .acl_host_data       (acl_data),
      .acl_fabric_req_valid(acl_fabric_req_valid),
      .acl_fabric_req      (acl_fabric_req),
      .fabric_acl_req_ready(fabric_req_ready[REQ_ACL]),
      .fabric_req_perf     (fabric_req_perf),
      .intake_acl_version  (acl_version)
  );

  uaru_table_writer u_writer (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_writer_start     (writer_start),
      .seq_writer_cmd       (cmd_t'(writer_cmd)),
      .writer_seq_done      (writer_done),
      .writer_seq_status    (writer_status_e),
      .writer_seq_data      (writer_data),
      .writer_cpl_read_valid(writer_cpl_read_valid),
      .writer_cpl_read_data (writer_cpl_read_data),
      .host_fabric_req_valid(host_fabric_req_valid),
      .host_fabric_req      (host_fabric_req),
      .fabric_host_req_ready(fabric_req_ready[REQ_HOST]),
      .fabric_req_perf      (fabric_req_perf),
      .fabric_req_rsp       (fabric_req_rsp)
  );

  assign acl_status = 8'(acl_status_e);
  assign writer_status = 8'(writer_status_e);
  assign walk_out = walk_leaf_req_s32;
  assign perf = fabric_req_perf;
  assign acl_req_valid = acl_fabric_req_valid;
  assign acl_req_ready = fabric_req_ready[REQ_ACL];
  assign acl_req = acl_fabric_req;

  // LEVEL TAPS
  // Bank addresses one stage before the access stage
  for (genvar k = 1; k <= AclLevels; k++) begin : g_tap
    assign read_en[k-1] = u_acl_walk.g_level[k].level_ram_rd_en;
    assign read_addr[(k-1)*AclNodeAddrW+:AclNodeAddrW] = AclNodeAddrW'(
        u_acl_walk.g_level[k].level_ram_addr);
    assign ecc_valid[k-1] = walk_fabric_ecc[k-1].valid;
    assign ecc_uncorr[k-1] = walk_fabric_ecc[k-1].uncorr;
  end

endmodule
