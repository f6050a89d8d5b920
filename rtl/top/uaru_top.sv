// Top level of the Uaru-LPM route lookup engine.
module uaru_top
  import uaru_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // KEYS
    input  logic                s_key_axis_tvalid,
    output logic                s_key_axis_tready,
    input  logic [KeyAxisW-1:0] s_key_axis_tdata,
    input  logic                s_key_axis_tlast,

    // RESULTS
    output logic                   m_result_axis_tvalid,
    input  logic                   m_result_axis_tready,
    output logic [ResultAxisW-1:0] m_result_axis_tdata,
    output logic                   m_result_axis_tlast,

    // COMMANDS
    input  logic                s_cmd_axis_tvalid,
    output logic                s_cmd_axis_tready,
    input  logic [CmdAxisW-1:0] s_cmd_axis_tdata,
    input  logic                s_cmd_axis_tlast,

    // COMPLETIONS
    output logic                m_cpl_axis_tvalid,
    input  logic                m_cpl_axis_tready,
    output logic [CplAxisW-1:0] m_cpl_axis_tdata,
    output logic                m_cpl_axis_tlast,

    // CSR
    input  logic                s_csr_axil_awvalid,
    output logic                s_csr_axil_awready,
    input  logic [CsrAddrW-1:0] s_csr_axil_awaddr,
    input  logic [         2:0] s_csr_axil_awprot,
    input  logic                s_csr_axil_wvalid,
    output logic                s_csr_axil_wready,
    input  logic [CsrDataW-1:0] s_csr_axil_wdata,
    input  logic [         3:0] s_csr_axil_wstrb,
    output logic                s_csr_axil_bvalid,
    input  logic                s_csr_axil_bready,
    output logic [         1:0] s_csr_axil_bresp,
    input  logic                s_csr_axil_arvalid,
    output logic                s_csr_axil_arready,
    input  logic [CsrAddrW-1:0] s_csr_axil_araddr,
    input  logic [         2:0] s_csr_axil_arprot,
    output logic                s_csr_axil_rvalid,
    input  logic                s_csr_axil_rready,
    output logic [CsrDataW-1:0] s_csr_axil_rdata,
    output logic [         1:0] s_csr_axil_rresp,

    output logic irq
);

  // RESET
  logic rst_sync_n;

  uaru_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n      (rst_sync_n)
  );

  // MAINTENANCE BUS
  logic          [NumRequester-1:0] req_fabric_valid;
  maint_req_t                       req_fabric_req               [   NumRequester];
  logic          [NumRequester-1:0] fabric_req_ready;
  maint_perf_t                      fabric_req_perf;
  maint_rsp_t                       fabric_req_rsp;
  logic          [  BubbleSeqW-1:0] fabric_req_retired_seq;
  logic                             fabric_intake_queue_busy;
  maint_head_t                      fabric_ram_head;
  init_bus_t                        fabric_ram_init;
  maint_done_t                      ram_fabric_done;
  maint_rsp_t                       ram_fabric_rsp;
  ecc_event_t                       ram_fabric_ecc               [     NumEccPort];

  logic                             host_fabric_req_valid;
  maint_req_t                       host_fabric_req;
  logic                             route_fabric_req_valid;
  maint_req_t                       route_fabric_req;
  logic                             inject_fabric_req_valid;
  maint_req_t                       inject_fabric_req;
  logic                             scrub_fabric_req_valid;
  maint_req_t                       scrub_fabric_req;
  logic                             scrub_intake_request;
  logic                             scrub_intake_force;

  maint_done_t                      route_fabric_done;
  maint_rsp_t                       route_fabric_rsp;
  ecc_event_t                       route_fabric_ecc             [  RouteEccPorts];
  maint_done_t                      nexthop_fabric_done;
  maint_rsp_t                       nexthop_fabric_rsp;
  ecc_event_t                       nexthop_fabric_ecc           [NexthopEccPorts];
  maint_done_t                      leaf_fabric_done;
  maint_rsp_t                       leaf_fabric_rsp;
  ecc_event_t                       leaf_fabric_ecc              [AclLeafEccPorts];

  // STATISTICS
  logic          [     PktLenW-1:0] nexthop_stats_pkt_len_s53;
  maint_done_t                      stats_fabric_done;
  maint_rsp_t                       stats_fabric_rsp;
  ecc_event_t                       stats_fabric_ecc             [  StatsEccPorts];
  logic                             stats_fabric_req_valid;
  maint_req_t                       stats_fabric_req;
  logic                             stats_host_done;
  cmd_status_e                      stats_host_status;
  logic          [    CplDataW-1:0] stats_host_data;
  logic          [  BeatCountW-1:0] stats_host_beats;
  logic                             stats_cpl_read_valid;
  logic          [  MaintDataW-1:0] stats_cpl_read_data;
  ecc_event_t                       hostlp_fabric_ecc            [ HostLpEccPorts];
  logic                             repair_fabric_req_valid;
  maint_req_t                       repair_fabric_req;
  logic                             repair_intake_pending;

  // PIPELINE
  slot_t                            intake_fabric_slot_s1;
  lookup_key_t                      intake_route_key_s4;
  route_out_t                       route_nexthop_out_s42;
  acl_walk_out_t                    walk_leaf_req_s32;
  acl_out_t                         leaf_nexthop_acl_s42;
  logic                             nexthop_output_valid_s53;
  result_t                          nexthop_output_result_s53;
  slot_t                            nexthop_fabric_slot_s53;
  logic                             output_intake_release;

  // CONTROL AND STATUS
  logic                             fabric_init_done;
  logic          [            31:0] fabric_csr_init_progress;
  logic                             update_fabric_ready;
  logic                             host_intake_pending;
  logic                             update_intake_pending;
  logic                             maint_intake_pending;
  profile_t      [  NumProfile-1:0] csr_intake_profile;
  logic          [             3:0] csr_route_move_limit;
  logic          [            31:0] route_csr_alloc_free         [   NumAllocator];
  logic                             intake_csr_key_accepted;
  logic                             intake_csr_bubble_forced;
  logic                             output_csr_result_sent;
  logic                             csr_fabric_errlog_pop;
  errlog_sel_e                      csr_fabric_errlog_pop_sel;
  logic                             csr_fabric_errlog_clear;
  logic          [            63:0] fabric_csr_errlog_entry;
  logic          [            31:0] fabric_csr_errlog_status;
  logic          [            31:0] fabric_csr_ecc_corrected;
  logic          [            31:0] fabric_csr_ecc_uncorrectable;
  logic                             fabric_csr_irq_corrected;
  logic                             fabric_csr_irq_uncorrectable;
  logic                             fabric_csr_irq_overflow;

  logic          [ NumExecutor-1:0] host_exe_start;
  cmd_t                             host_exe_cmd;
  logic          [ NumExecutor-1:0] exe_host_done;
  cmd_status_e                      exe_host_status              [    NumExecutor];
  logic          [    CplDataW-1:0] exe_host_data                [    NumExecutor];
  logic          [  BeatCountW-1:0] exe_host_beats               [    NumExecutor];
  logic          [ NumExecutor-1:0] exe_cpl_read_valid;
  logic          [  MaintDataW-1:0] exe_cpl_read_data            [    NumExecutor];
  logic          [             7:0] csr_route_bucket_budget;
  logic          [            31:0] route_csr_host_routes;
  logic          [            31:0] route_csr_lp_routes;
  logic          [            31:0] route_csr_cuckoo_moves;
  logic          [   AclTables-1:0] intake_csr_acl_version;
  logic                             csr_scrub_enable;
  logic          [            15:0] csr_scrub_interval;
  logic          [            15:0] csr_scrub_timer;
  logic          [            31:0] scrub_csr_position;
  logic          [            31:0] scrub_csr_passes;

  // ACL WALK AND COMMANDS
  maint_done_t                      intake_fabric_done;
  acl_key_t                         intake_acl_key_s4;
  maint_done_t                      walk_fabric_done;
  maint_rsp_t                       walk_fabric_rsp;
  ecc_event_t                       walk_fabric_ecc              [AclWalkEccPorts];
  logic                             acl_fabric_req_valid;
  maint_req_t                       acl_fabric_req;
  logic                             acl_host_done;
  cmd_status_e                      acl_host_status;
  logic          [    CplDataW-1:0] acl_host_data;

  logic                             host_route_cmd_valid;
  cmd_t                             host_route_cmd;
  logic                             route_host_cmd_ready;
  logic                             route_host_done_valid;
  cmd_status_e                      route_host_done_status;

  // REQUESTER PORTS
  // The ACL, statistics and repair requester ports stay idle today
  always_comb begin
    req_fabric_valid = '0;
    for (int unsigned index = 0; index < NumRequester; index++) begin
      req_fabric_req[index] = '0;
    end
    req_fabric_valid[REQ_HOST]   = host_fabric_req_valid;
    req_fabric_req[REQ_HOST]     = host_fabric_req;
    req_fabric_valid[REQ_ROUTE]  = route_fabric_req_valid;
    req_fabric_req[REQ_ROUTE]    = route_fabric_req;
    req_fabric_valid[REQ_INJECT] = inject_fabric_req_valid;
    req_fabric_req[REQ_INJECT]   = inject_fabric_req;
    req_fabric_valid[REQ_SCRUB]  = scrub_fabric_req_valid;
    req_fabric_req[REQ_SCRUB]    = scrub_fabric_req;
    req_fabric_valid[REQ_ACL]    = acl_fabric_req_valid;
    req_fabric_req[REQ_ACL]      = acl_fabric_req;
    req_fabric_valid[REQ_STATS]  = stats_fabric_req_valid;
    req_fabric_req[REQ_STATS]    = stats_fabric_req;
    req_fabric_valid[REQ_REPAIR] = repair_fabric_req_valid;
    req_fabric_req[REQ_REPAIR]   = repair_fabric_req;
  end

  // MEMORY COLLECTION
  // Every memory drives zero when it has nothing to report, so an OR merges them.
  assign ram_fabric_done = route_fabric_done | nexthop_fabric_done | intake_fabric_done |
      walk_fabric_done | leaf_fabric_done | stats_fabric_done;
  assign ram_fabric_rsp  = route_fabric_rsp | nexthop_fabric_rsp | walk_fabric_rsp |
      leaf_fabric_rsp | stats_fabric_rsp;

  always_comb begin
    for (int unsigned index = 0; index < NumEccPort; index++) begin
      ram_fabric_ecc[index] = '0;
    end
    for (int unsigned index = 0; index < RouteEccPorts; index++) begin
      ram_fabric_ecc[EccBaseRoute+index] = route_fabric_ecc[index];
    end
    for (int unsigned index = 0; index < NexthopEccPorts; index++) begin
      ram_fabric_ecc[EccBaseNexthop+index] = nexthop_fabric_ecc[index];
    end
    for (int unsigned index = 0; index < AclWalkEccPorts; index++) begin
      ram_fabric_ecc[EccBaseAclWalk+index] = walk_fabric_ecc[index];
    end
    for (int unsigned index = 0; index < AclLeafEccPorts; index++) begin
      ram_fabric_ecc[EccBaseAclLeaf+index] = leaf_fabric_ecc[index];
    end
    for (int unsigned index = 0; index < StatsEccPorts; index++) begin
      ram_fabric_ecc[EccBaseStats+index] = stats_fabric_ecc[index];
    end
    for (int unsigned index = 0; index < HostLpEccPorts; index++) begin
      ram_fabric_ecc[EccBaseHostLp+index] = hostlp_fabric_ecc[index];
    end
  end

  // EXECUTOR PORTS
  // The inject and ACL executors return no read data, and only the counter
  // read has a second completion beat.
  logic                       inject_host_done;
  cmd_status_e                inject_host_status;
  logic        [CplDataW-1:0] inject_host_data;

  always_comb begin
    exe_host_done[EXE_ACL]         = acl_host_done;
    exe_host_status[EXE_ACL]       = acl_host_status;
    exe_host_data[EXE_ACL]         = acl_host_data;
    exe_host_beats[EXE_ACL]        = BeatCountW'(1);
    exe_cpl_read_valid[EXE_ACL]    = 1'b0;
    exe_cpl_read_data[EXE_ACL]     = '0;
    exe_host_done[EXE_STATS]       = stats_host_done;
    exe_host_status[EXE_STATS]     = stats_host_status;
    exe_host_data[EXE_STATS]       = stats_host_data;
    exe_host_beats[EXE_STATS]      = stats_host_beats;
    exe_cpl_read_valid[EXE_STATS]  = stats_cpl_read_valid;
    exe_cpl_read_data[EXE_STATS]   = stats_cpl_read_data;
    exe_host_done[EXE_INJECT]      = inject_host_done;
    exe_host_status[EXE_INJECT]    = inject_host_status;
    exe_host_data[EXE_INJECT]      = inject_host_data;
    exe_host_beats[EXE_INJECT]     = BeatCountW'(1);
    exe_cpl_read_valid[EXE_INJECT] = 1'b0;
    exe_cpl_read_data[EXE_INJECT]  = '0;
  end

  assign maint_intake_pending = host_intake_pending | update_intake_pending | fabric_intake_queue_busy
                              | repair_intake_pending;


  // FABRIC
  uaru_fabric u_fabric (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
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
      .output_fabric_slot_retire   (nexthop_fabric_slot_s53),
      .update_fabric_ready         (update_fabric_ready),
      .fabric_init_done            (fabric_init_done),
      .fabric_csr_init_progress    (fabric_csr_init_progress),
      .csr_fabric_errlog_pop       (csr_fabric_errlog_pop),
      .csr_fabric_errlog_pop_sel   (csr_fabric_errlog_pop_sel),
      .csr_fabric_errlog_clear     (csr_fabric_errlog_clear),
      .fabric_csr_errlog_entry     (fabric_csr_errlog_entry),
      .fabric_csr_errlog_status    (fabric_csr_errlog_status),
      .fabric_csr_ecc_corrected    (fabric_csr_ecc_corrected),
      .fabric_csr_ecc_uncorrectable(fabric_csr_ecc_uncorrectable),
      .fabric_csr_irq_corrected    (fabric_csr_irq_corrected),
      .fabric_csr_irq_uncorrectable(fabric_csr_irq_uncorrectable),
      .fabric_csr_irq_overflow     (fabric_csr_irq_overflow)
  );

  // KEY INTAKE
  uaru_key_intake u_key_intake (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .s_key_axis_tvalid       (s_key_axis_tvalid),
      .s_key_axis_tready       (s_key_axis_tready),
      .s_key_axis_tdata        (s_key_axis_tdata),
      .s_key_axis_tlast        (s_key_axis_tlast),
      .csr_intake_profile      (csr_intake_profile),
      .fabric_intake_init_done (fabric_init_done),
      .maint_intake_pending    (maint_intake_pending),
      .scrub_intake_request    (scrub_intake_request),
      .scrub_intake_force      (scrub_intake_force),
      .output_intake_release   (output_intake_release),
      .fabric_ram_head         (fabric_ram_head),
      .intake_fabric_done      (intake_fabric_done),
      .intake_fabric_slot_s1   (intake_fabric_slot_s1),
      .intake_route_key_s4     (intake_route_key_s4),
      .intake_acl_key_s4       (intake_acl_key_s4),
      .intake_csr_acl_version  (intake_csr_acl_version),
      .intake_csr_key_accepted (intake_csr_key_accepted),
      .intake_csr_bubble_forced(intake_csr_bubble_forced)
  );

  // ACL WALK AND COMMANDS

  uaru_acl_walk u_acl_walk (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .intake_acl_key_s4(intake_acl_key_s4),
      .fabric_ram_head  (fabric_ram_head),
      .fabric_ram_init  (fabric_ram_init),
      .walk_fabric_done (walk_fabric_done),
      .walk_fabric_rsp  (walk_fabric_rsp),
      .walk_fabric_ecc  (walk_fabric_ecc),
      .walk_leaf_req_s32(walk_leaf_req_s32)
  );

  uaru_acl_cmd u_acl_cmd (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .host_acl_start      (host_exe_start[EXE_ACL]),
      .host_acl_cmd        (host_exe_cmd),
      .acl_host_done       (acl_host_done),
      .acl_host_status     (acl_host_status),
      .acl_host_data       (acl_host_data),
      .acl_fabric_req_valid(acl_fabric_req_valid),
      .acl_fabric_req      (acl_fabric_req),
      .fabric_acl_req_ready(fabric_req_ready[REQ_ACL]),
      .fabric_req_perf     (fabric_req_perf),
      .intake_acl_version  (intake_csr_acl_version)
  );

  // ROUTE LOOKUP
  uaru_route_lookup u_route_lookup (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .intake_route_slot_s1   (intake_fabric_slot_s1),
      .intake_route_key_s4    (intake_route_key_s4),
      .fabric_ram_head        (fabric_ram_head),
      .fabric_ram_init        (fabric_ram_init),
      .route_fabric_done      (route_fabric_done),
      .route_fabric_rsp       (route_fabric_rsp),
      .route_fabric_ecc       (route_fabric_ecc),
      .hostlp_fabric_ecc      (hostlp_fabric_ecc),
      .repair_fabric_req_valid(repair_fabric_req_valid),
      .repair_fabric_req      (repair_fabric_req),
      .fabric_repair_req_ready(fabric_req_ready[REQ_REPAIR]),
      .fabric_req_perf        (fabric_req_perf),
      .fabric_req_rsp         (fabric_req_rsp),
      .repair_intake_pending  (repair_intake_pending),
      .route_nexthop_out_s42  (route_nexthop_out_s42)
  );

  // ACL LEAF MATCHER
  uaru_acl_leaf u_acl_leaf (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .walk_leaf_req_s32   (walk_leaf_req_s32),
      .fabric_ram_head     (fabric_ram_head),
      .fabric_ram_init     (fabric_ram_init),
      .leaf_fabric_done    (leaf_fabric_done),
      .leaf_fabric_rsp     (leaf_fabric_rsp),
      .leaf_fabric_ecc     (leaf_fabric_ecc),
      .leaf_nexthop_acl_s42(leaf_nexthop_acl_s42)
  );

  // NEXT HOP AND ECMP
  uaru_nexthop u_nexthop (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .route_nexthop_out_s42    (route_nexthop_out_s42),
      .leaf_nexthop_acl_s42     (leaf_nexthop_acl_s42),
      .fabric_ram_head          (fabric_ram_head),
      .fabric_ram_init          (fabric_ram_init),
      .nexthop_fabric_done      (nexthop_fabric_done),
      .nexthop_fabric_rsp       (nexthop_fabric_rsp),
      .nexthop_fabric_ecc       (nexthop_fabric_ecc),
      .nexthop_output_valid_s53 (nexthop_output_valid_s53),
      .nexthop_output_result_s53(nexthop_output_result_s53),
      .nexthop_fabric_slot_s53  (nexthop_fabric_slot_s53),
      .nexthop_stats_pkt_len_s53(nexthop_stats_pkt_len_s53)
  );

  // STATISTICS COUNTERS
  uaru_stats u_stats (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .nexthop_output_valid_s53 (nexthop_output_valid_s53),
      .nexthop_output_result_s53(nexthop_output_result_s53),
      .nexthop_fabric_slot_s53  (nexthop_fabric_slot_s53),
      .nexthop_stats_pkt_len_s53(nexthop_stats_pkt_len_s53),
      .fabric_ram_head          (fabric_ram_head),
      .fabric_ram_init          (fabric_ram_init),
      .stats_fabric_done        (stats_fabric_done),
      .stats_fabric_rsp         (stats_fabric_rsp),
      .stats_fabric_ecc         (stats_fabric_ecc)
  );

  uaru_counter_exec u_counter_exec (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .host_stats_start      (host_exe_start[EXE_STATS]),
      .host_exe_cmd          (host_exe_cmd),
      .stats_host_done       (stats_host_done),
      .stats_host_status     (stats_host_status),
      .stats_host_data       (stats_host_data),
      .stats_host_beats      (stats_host_beats),
      .stats_cpl_read_valid  (stats_cpl_read_valid),
      .stats_cpl_read_data   (stats_cpl_read_data),
      .stats_fabric_req_valid(stats_fabric_req_valid),
      .stats_fabric_req      (stats_fabric_req),
      .fabric_stats_req_ready(fabric_req_ready[REQ_STATS]),
      .fabric_req_perf       (fabric_req_perf),
      .fabric_req_rsp        (fabric_req_rsp)
  );

  // RESULT OUTPUT
  uaru_result_out u_result_out (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .nexthop_output_valid_s53 (nexthop_output_valid_s53),
      .nexthop_output_result_s53(nexthop_output_result_s53),
      .m_result_axis_tvalid     (m_result_axis_tvalid),
      .m_result_axis_tready     (m_result_axis_tready),
      .m_result_axis_tdata      (m_result_axis_tdata),
      .m_result_axis_tlast      (m_result_axis_tlast),
      .output_intake_release    (output_intake_release),
      .output_csr_result_sent   (output_csr_result_sent)
  );

  // HOST INTERFACE
  uaru_host_if u_host_if (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
      .s_cmd_axis_tvalid           (s_cmd_axis_tvalid),
      .s_cmd_axis_tready           (s_cmd_axis_tready),
      .s_cmd_axis_tdata            (s_cmd_axis_tdata),
      .s_cmd_axis_tlast            (s_cmd_axis_tlast),
      .m_cpl_axis_tvalid           (m_cpl_axis_tvalid),
      .m_cpl_axis_tready           (m_cpl_axis_tready),
      .m_cpl_axis_tdata            (m_cpl_axis_tdata),
      .m_cpl_axis_tlast            (m_cpl_axis_tlast),
      .s_csr_axil_awvalid          (s_csr_axil_awvalid),
      .s_csr_axil_awready          (s_csr_axil_awready),
      .s_csr_axil_awaddr           (s_csr_axil_awaddr),
      .s_csr_axil_awprot           (s_csr_axil_awprot),
      .s_csr_axil_wvalid           (s_csr_axil_wvalid),
      .s_csr_axil_wready           (s_csr_axil_wready),
      .s_csr_axil_wdata            (s_csr_axil_wdata),
      .s_csr_axil_wstrb            (s_csr_axil_wstrb),
      .s_csr_axil_bvalid           (s_csr_axil_bvalid),
      .s_csr_axil_bready           (s_csr_axil_bready),
      .s_csr_axil_bresp            (s_csr_axil_bresp),
      .s_csr_axil_arvalid          (s_csr_axil_arvalid),
      .s_csr_axil_arready          (s_csr_axil_arready),
      .s_csr_axil_araddr           (s_csr_axil_araddr),
      .s_csr_axil_arprot           (s_csr_axil_arprot),
      .s_csr_axil_rvalid           (s_csr_axil_rvalid),
      .s_csr_axil_rready           (s_csr_axil_rready),
      .s_csr_axil_rdata            (s_csr_axil_rdata),
      .s_csr_axil_rresp            (s_csr_axil_rresp),
      .irq                         (irq),
      .host_fabric_req_valid       (host_fabric_req_valid),
      .host_fabric_req             (host_fabric_req),
      .fabric_host_req_ready       (fabric_req_ready[REQ_HOST]),
      .fabric_req_perf             (fabric_req_perf),
      .fabric_req_rsp              (fabric_req_rsp),
      .fabric_req_retired_seq      (fabric_req_retired_seq),
      .host_intake_pending         (host_intake_pending),
      .host_route_cmd_valid        (host_route_cmd_valid),
      .host_route_cmd              (host_route_cmd),
      .route_host_cmd_ready        (route_host_cmd_ready),
      .route_host_done_valid       (route_host_done_valid),
      .route_host_done_status      (route_host_done_status),
      .host_exe_start              (host_exe_start),
      .host_exe_cmd                (host_exe_cmd),
      .exe_host_done               (exe_host_done),
      .exe_host_status             (exe_host_status),
      .exe_host_data               (exe_host_data),
      .exe_host_beats              (exe_host_beats),
      .exe_cpl_read_valid          (exe_cpl_read_valid),
      .exe_cpl_read_data           (exe_cpl_read_data),
      .fabric_init_done            (fabric_init_done),
      .fabric_csr_init_progress    (fabric_csr_init_progress),
      .csr_intake_profile          (csr_intake_profile),
      .csr_route_move_limit        (csr_route_move_limit),
      .csr_route_bucket_budget     (csr_route_bucket_budget),
      .route_csr_alloc_free        (route_csr_alloc_free),
      .route_csr_host_routes       (route_csr_host_routes),
      .route_csr_lp_routes         (route_csr_lp_routes),
      .route_csr_cuckoo_moves      (route_csr_cuckoo_moves),
      .intake_csr_acl_version      (intake_csr_acl_version),
      .csr_scrub_enable            (csr_scrub_enable),
      .csr_scrub_interval          (csr_scrub_interval),
      .csr_scrub_timer             (csr_scrub_timer),
      .scrub_csr_position          (scrub_csr_position),
      .scrub_csr_passes            (scrub_csr_passes),
      .intake_csr_key_accepted     (intake_csr_key_accepted),
      .intake_csr_bubble_forced    (intake_csr_bubble_forced),
      .output_csr_result_sent      (output_csr_result_sent),
      .csr_fabric_errlog_pop       (csr_fabric_errlog_pop),
      .csr_fabric_errlog_pop_sel   (csr_fabric_errlog_pop_sel),
      .csr_fabric_errlog_clear     (csr_fabric_errlog_clear),
      .fabric_csr_errlog_entry     (fabric_csr_errlog_entry),
      .fabric_csr_errlog_status    (fabric_csr_errlog_status),
      .fabric_csr_ecc_corrected    (fabric_csr_ecc_corrected),
      .fabric_csr_ecc_uncorrectable(fabric_csr_ecc_uncorrectable),
      .fabric_csr_irq_corrected    (fabric_csr_irq_corrected),
      .fabric_csr_irq_uncorrectable(fabric_csr_irq_uncorrectable),
      .fabric_csr_irq_overflow     (fabric_csr_irq_overflow)
  );

  // SCRUBBER AND ERROR INJECTION
  // Every requester port that can post, other than the scrubber's own
  logic req_scrub_other_valid;

  assign req_scrub_other_valid = host_fabric_req_valid | route_fabric_req_valid |
      acl_fabric_req_valid | stats_fabric_req_valid | inject_fabric_req_valid |
      repair_fabric_req_valid;

  uaru_scrub u_scrub (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .csr_scrub_enable        (csr_scrub_enable),
      .csr_scrub_interval      (csr_scrub_interval),
      .csr_scrub_timer         (csr_scrub_timer),
      .fabric_init_done        (fabric_init_done),
      .host_scrub_cmd_busy     (host_intake_pending),
      .fabric_intake_queue_busy(fabric_intake_queue_busy),
      .req_scrub_other_valid   (req_scrub_other_valid),
      .fabric_req_ready        (fabric_req_ready),
      .scrub_fabric_req_valid  (scrub_fabric_req_valid),
      .scrub_fabric_req        (scrub_fabric_req),
      .fabric_req_perf         (fabric_req_perf),
      .fabric_req_rsp          (fabric_req_rsp),
      .scrub_intake_request    (scrub_intake_request),
      .scrub_intake_force      (scrub_intake_force),
      .scrub_csr_position      (scrub_csr_position),
      .scrub_csr_passes        (scrub_csr_passes)
  );

  uaru_mem_inject u_mem_inject (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .host_inject_start      (host_exe_start[EXE_INJECT]),
      .host_inject_cmd        (host_exe_cmd),
      .inject_host_done       (inject_host_done),
      .inject_host_status     (inject_host_status),
      .inject_host_data       (inject_host_data),
      .inject_fabric_req_valid(inject_fabric_req_valid),
      .inject_fabric_req      (inject_fabric_req),
      .fabric_inject_req_ready(fabric_req_ready[REQ_INJECT]),
      .fabric_req_perf        (fabric_req_perf),
      .fabric_req_rsp         (fabric_req_rsp)
  );

  // ROUTE UPDATE ENGINE
  uaru_route_engine u_route_engine (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .host_route_cmd_valid   (host_route_cmd_valid),
      .host_route_cmd         (host_route_cmd),
      .route_host_cmd_ready   (route_host_cmd_ready),
      .route_host_done_valid  (route_host_done_valid),
      .route_host_done_status (route_host_done_status),
      .route_fabric_req_valid (route_fabric_req_valid),
      .route_fabric_req       (route_fabric_req),
      .fabric_route_req_ready (fabric_req_ready[REQ_ROUTE]),
      .fabric_req_perf        (fabric_req_perf),
      .fabric_req_rsp         (fabric_req_rsp),
      .fabric_req_retired_seq (fabric_req_retired_seq),
      .fabric_init_done       (fabric_init_done),
      .update_fabric_ready    (update_fabric_ready),
      .update_intake_pending  (update_intake_pending),
      .csr_route_move_limit   (csr_route_move_limit),
      .csr_route_bucket_budget(csr_route_bucket_budget),
      .route_csr_alloc_free   (route_csr_alloc_free),
      .route_csr_host_routes  (route_csr_host_routes),
      .route_csr_lp_routes    (route_csr_lp_routes),
      .route_csr_cuckoo_moves (route_csr_cuckoo_moves)
  );

endmodule
