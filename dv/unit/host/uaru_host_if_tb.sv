// Test harness that flattens the array ports of the host interface.
module uaru_host_if_tb
  import uaru_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           s_cmd_axis_tvalid,
    output logic                           s_cmd_axis_tready,
    input  logic [           CmdAxisW-1:0] s_cmd_axis_tdata,
    input  logic                           s_cmd_axis_tlast,
    output logic                           m_cpl_axis_tvalid,
    input  logic                           m_cpl_axis_tready,
    output logic [           CplAxisW-1:0] m_cpl_axis_tdata,
    output logic                           m_cpl_axis_tlast,
    input  logic                           s_csr_axil_awvalid,
    output logic                           s_csr_axil_awready,
    input  logic [           CsrAddrW-1:0] s_csr_axil_awaddr,
    input  logic [                    2:0] s_csr_axil_awprot,
    input  logic                           s_csr_axil_wvalid,
    output logic                           s_csr_axil_wready,
    input  logic [           CsrDataW-1:0] s_csr_axil_wdata,
    input  logic [                    3:0] s_csr_axil_wstrb,
    output logic                           s_csr_axil_bvalid,
    input  logic                           s_csr_axil_bready,
    output logic [                    1:0] s_csr_axil_bresp,
    input  logic                           s_csr_axil_arvalid,
    output logic                           s_csr_axil_arready,
    input  logic [           CsrAddrW-1:0] s_csr_axil_araddr,
    input  logic [                    2:0] s_csr_axil_arprot,
    output logic                           s_csr_axil_rvalid,
    input  logic                           s_csr_axil_rready,
    output logic [           CsrDataW-1:0] s_csr_axil_rdata,
    output logic [                    1:0] s_csr_axil_rresp,
    output logic                           irq,
    output logic                           host_fabric_req_valid,
    output logic [ $bits(maint_req_t)-1:0] host_fabric_req,
    input  logic                           fabric_host_req_ready,
    input  logic [$bits(maint_perf_t)-1:0] fabric_req_perf,
    input  logic [ $bits(maint_rsp_t)-1:0] fabric_req_rsp,
    input  logic [         BubbleSeqW-1:0] fabric_req_retired_seq,
    output logic                           host_intake_pending,
    output logic                           host_route_cmd_valid,
    output logic [       $bits(cmd_t)-1:0] host_route_cmd,
    input  logic                           route_host_cmd_ready,
    input  logic                           route_host_done_valid,
    input  logic [                    7:0] route_host_done_status,
    input  logic                           fabric_init_done,
    input  logic [                   31:0] fabric_csr_init_progress,
    output logic [      NumProfile*32-1:0] csr_intake_profile_flat,
    output logic [                    3:0] csr_route_move_limit,
    input  logic [    NumAllocator*32-1:0] route_csr_alloc_free_flat,
    input  logic                           intake_csr_key_accepted,
    input  logic                           intake_csr_bubble_forced,
    input  logic                           output_csr_result_sent,
    output logic                           csr_fabric_errlog_pop,
    output logic [                    1:0] csr_fabric_errlog_pop_sel,
    output logic                           csr_fabric_errlog_clear,
    input  logic [                   63:0] fabric_csr_errlog_entry,
    input  logic [                   31:0] fabric_csr_errlog_status,
    input  logic [                   31:0] fabric_csr_ecc_corrected,
    input  logic [                   31:0] fabric_csr_ecc_uncorrectable,
    input  logic                           fabric_csr_irq_corrected,
    input  logic                           fabric_csr_irq_uncorrectable,
    input  logic                           fabric_csr_irq_overflow
);

  profile_t    [ NumProfile-1:0] csr_intake_profile;
  logic        [           31:0] route_csr_alloc_free    [NumAllocator];

  // Executors, scrubber and table status are stand-ins in this bench. Each
  // executor completes one cycle after its start with status UNSUPPORTED.
  logic        [NumExecutor-1:0] host_exe_start;
  logic        [NumExecutor-1:0] exe_host_done;
  cmd_t                          host_exe_cmd;
  cmd_status_e                   exe_host_status         [ NumExecutor];
  logic        [   CplDataW-1:0] exe_host_data           [ NumExecutor];
  logic        [ BeatCountW-1:0] exe_host_beats          [ NumExecutor];
  logic        [ MaintDataW-1:0] exe_cpl_read_data       [ NumExecutor];
  logic        [            7:0] csr_route_bucket_budget;
  logic                          csr_scrub_enable;
  logic        [           15:0] csr_scrub_interval;
  logic        [           15:0] csr_scrub_timer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) exe_host_done <= '0;
    else exe_host_done <= host_exe_start;
  end

  for (genvar index = 0; index < NumExecutor; index++) begin : gen_exe
    assign exe_host_status[index] = ST_UNSUPPORTED;
    assign exe_host_data[index] = '0;
    assign exe_host_beats[index] = BeatCountW'(1);
    assign exe_cpl_read_data[index] = '0;
  end

  for (genvar index = 0; index < NumProfile; index++) begin : gen_profile
    assign csr_intake_profile_flat[32*index+:32] = csr_intake_profile[index];
  end

  for (genvar index = 0; index < NumAllocator; index++) begin : gen_alloc
    assign route_csr_alloc_free[index] = route_csr_alloc_free_flat[32*index+:32];
  end

  uaru_host_if u_host_if (
      .clk                         (clk),
      .rst_n                       (rst_n),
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
      .fabric_host_req_ready       (fabric_host_req_ready),
      .fabric_req_perf             (fabric_req_perf),
      .fabric_req_rsp              (fabric_req_rsp),
      .fabric_req_retired_seq      (fabric_req_retired_seq),
      .host_intake_pending         (host_intake_pending),
      .host_route_cmd_valid        (host_route_cmd_valid),
      .host_route_cmd              (host_route_cmd),
      .route_host_cmd_ready        (route_host_cmd_ready),
      .route_host_done_valid       (route_host_done_valid),
      .route_host_done_status      (cmd_status_e'(route_host_done_status)),
      .host_exe_start              (host_exe_start),
      .host_exe_cmd                (host_exe_cmd),
      .exe_host_done               (exe_host_done),
      .exe_host_status             (exe_host_status),
      .exe_host_data               (exe_host_data),
      .exe_host_beats              (exe_host_beats),
      .exe_cpl_read_valid          ('0),
      .exe_cpl_read_data           (exe_cpl_read_data),
      .csr_route_bucket_budget     (csr_route_bucket_budget),
      .route_csr_host_routes       ('0),
      .route_csr_lp_routes         ('0),
      .route_csr_cuckoo_moves      ('0),
      .intake_csr_acl_version      ('0),
      .csr_scrub_enable            (csr_scrub_enable),
      .csr_scrub_interval          (csr_scrub_interval),
      .csr_scrub_timer             (csr_scrub_timer),
      .scrub_csr_position          ('0),
      .scrub_csr_passes            ('0),
      .fabric_init_done            (fabric_init_done),
      .fabric_csr_init_progress    (fabric_csr_init_progress),
      .csr_intake_profile          (csr_intake_profile),
      .csr_route_move_limit        (csr_route_move_limit),
      .route_csr_alloc_free        (route_csr_alloc_free),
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

endmodule
