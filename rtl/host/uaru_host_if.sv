// Host interface: command stream, completions, CSRs and interrupt.
module uaru_host_if
  import uaru_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // command and completion streams
    input  logic                          s_cmd_axis_tvalid,
    output logic                          s_cmd_axis_tready,
    input  logic        [   CmdAxisW-1:0] s_cmd_axis_tdata,
    input  logic                          s_cmd_axis_tlast,
    output logic                          m_cpl_axis_tvalid,
    input  logic                          m_cpl_axis_tready,
    output logic        [   CplAxisW-1:0] m_cpl_axis_tdata,
    output logic                          m_cpl_axis_tlast,
    // AXI4-Lite
    input  logic                          s_csr_axil_awvalid,
    output logic                          s_csr_axil_awready,
    input  logic        [   CsrAddrW-1:0] s_csr_axil_awaddr,
    input  logic        [            2:0] s_csr_axil_awprot,
    input  logic                          s_csr_axil_wvalid,
    output logic                          s_csr_axil_wready,
    input  logic        [   CsrDataW-1:0] s_csr_axil_wdata,
    input  logic        [            3:0] s_csr_axil_wstrb,
    output logic                          s_csr_axil_bvalid,
    input  logic                          s_csr_axil_bready,
    output logic        [            1:0] s_csr_axil_bresp,
    input  logic                          s_csr_axil_arvalid,
    output logic                          s_csr_axil_arready,
    input  logic        [   CsrAddrW-1:0] s_csr_axil_araddr,
    input  logic        [            2:0] s_csr_axil_arprot,
    output logic                          s_csr_axil_rvalid,
    input  logic                          s_csr_axil_rready,
    output logic        [   CsrDataW-1:0] s_csr_axil_rdata,
    output logic        [            1:0] s_csr_axil_rresp,
    output logic                          irq,
    // maintenance requester
    output logic                          host_fabric_req_valid,
    output maint_req_t                    host_fabric_req,
    input  logic                          fabric_host_req_ready,
    input  maint_perf_t                   fabric_req_perf,
    input  maint_rsp_t                    fabric_req_rsp,
    input  logic        [ BubbleSeqW-1:0] fabric_req_retired_seq,
    output logic                          host_intake_pending,
    // route engine
    output logic                          host_route_cmd_valid,
    output cmd_t                          host_route_cmd,
    input  logic                          route_host_cmd_ready,
    input  logic                          route_host_done_valid,
    input  cmd_status_e                   route_host_done_status,
    // executors outside the host interface (index executor_e)
    output logic        [NumExecutor-1:0] host_exe_start,
    output cmd_t                          host_exe_cmd,
    input  logic        [NumExecutor-1:0] exe_host_done,
    input  cmd_status_e                   exe_host_status             [ NumExecutor],
    input  logic        [   CplDataW-1:0] exe_host_data               [ NumExecutor],
    input  logic        [ BeatCountW-1:0] exe_host_beats              [ NumExecutor],
    input  logic        [NumExecutor-1:0] exe_cpl_read_valid,
    input  logic        [ MaintDataW-1:0] exe_cpl_read_data           [ NumExecutor],
    // status and CSR fields
    input  logic                          fabric_init_done,
    input  logic        [           31:0] fabric_csr_init_progress,
    output profile_t    [ NumProfile-1:0] csr_intake_profile,
    output logic        [            3:0] csr_route_move_limit,
    output logic        [            7:0] csr_route_bucket_budget,
    input  logic        [           31:0] route_csr_alloc_free        [NumAllocator],
    input  logic        [           31:0] route_csr_host_routes,
    input  logic        [           31:0] route_csr_lp_routes,
    input  logic        [           31:0] route_csr_cuckoo_moves,
    input  logic        [  AclTables-1:0] intake_csr_acl_version,
    output logic                          csr_scrub_enable,
    output logic        [           15:0] csr_scrub_interval,
    output logic        [           15:0] csr_scrub_timer,
    input  logic        [           31:0] scrub_csr_position,
    input  logic        [           31:0] scrub_csr_passes,
    input  logic                          intake_csr_key_accepted,
    input  logic                          intake_csr_bubble_forced,
    input  logic                          output_csr_result_sent,
    output logic                          csr_fabric_errlog_pop,
    output errlog_sel_e                   csr_fabric_errlog_pop_sel,
    output logic                          csr_fabric_errlog_clear,
    input  logic        [           63:0] fabric_csr_errlog_entry,
    input  logic        [           31:0] fabric_csr_errlog_status,
    input  logic        [           31:0] fabric_csr_ecc_corrected,
    input  logic        [           31:0] fabric_csr_ecc_uncorrectable,
    input  logic                          fabric_csr_irq_corrected,
    input  logic                          fabric_csr_irq_uncorrectable,
    input  logic                          fabric_csr_irq_overflow
);

  localparam int unsigned CplQueueDepth = 4;

  logic                         parser_seq_valid;
  logic                         seq_parser_ready;
  cmd_t                         parser_seq_cmd;
  logic                         parser_seq_bad;
  logic                         parser_csr_cmd_received;
  logic                         cpl_seq_slot_free;
  logic                         cpl_seq_read_free;
  logic                         seq_cpl_reserve;
  logic                         seq_cpl_reserve_read;
  logic                         seq_cpl_push;
  cpl_header_t                  seq_cpl_header;
  logic                         seq_cpl_wait;
  logic        [BubbleSeqW-1:0] seq_cpl_wait_seq;
  logic                         seq_writer_start;
  cmd_t                         seq_writer_cmd;
  logic                         writer_seq_done;
  cmd_status_e                  writer_seq_status;
  logic        [  CplDataW-1:0] writer_seq_data;
  logic                         writer_cpl_read_valid;
  logic        [MaintDataW-1:0] writer_cpl_read_data;
  logic                         any_cpl_read_valid;
  logic        [MaintDataW-1:0] any_cpl_read_data;
  logic                         cpl_csr_sent;
  logic                         cpl_csr_bad_sent;
  logic                         cpl_csr_stalled;

  // COMMAND PATH
  uaru_cmd_parser u_cmd_parser (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .fabric_init_done       (fabric_init_done),
      .s_cmd_axis_tvalid      (s_cmd_axis_tvalid),
      .s_cmd_axis_tready      (s_cmd_axis_tready),
      .s_cmd_axis_tdata       (s_cmd_axis_tdata),
      .s_cmd_axis_tlast       (s_cmd_axis_tlast),
      .parser_seq_valid       (parser_seq_valid),
      .seq_parser_ready       (seq_parser_ready),
      .parser_seq_cmd         (parser_seq_cmd),
      .parser_seq_bad         (parser_seq_bad),
      .parser_csr_cmd_received(parser_csr_cmd_received)
  );

  uaru_cmd_sequencer u_cmd_sequencer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .parser_seq_valid      (parser_seq_valid),
      .seq_parser_ready      (seq_parser_ready),
      .parser_seq_cmd        (parser_seq_cmd),
      .parser_seq_bad        (parser_seq_bad),
      .cpl_seq_slot_free     (cpl_seq_slot_free),
      .cpl_seq_read_free     (cpl_seq_read_free),
      .seq_cpl_reserve       (seq_cpl_reserve),
      .seq_cpl_reserve_read  (seq_cpl_reserve_read),
      .seq_cpl_push          (seq_cpl_push),
      .seq_cpl_header        (seq_cpl_header),
      .seq_cpl_wait          (seq_cpl_wait),
      .seq_cpl_wait_seq      (seq_cpl_wait_seq),
      .seq_writer_start      (seq_writer_start),
      .seq_writer_cmd        (seq_writer_cmd),
      .writer_seq_done       (writer_seq_done),
      .writer_seq_status     (writer_seq_status),
      .writer_seq_data       (writer_seq_data),
      .host_route_cmd_valid  (host_route_cmd_valid),
      .host_route_cmd        (host_route_cmd),
      .route_host_cmd_ready  (route_host_cmd_ready),
      .route_host_done_valid (route_host_done_valid),
      .route_host_done_status(route_host_done_status),
      .host_exe_start        (host_exe_start),
      .host_exe_cmd          (host_exe_cmd),
      .exe_host_done         (exe_host_done),
      .exe_host_status       (exe_host_status),
      .exe_host_data         (exe_host_data),
      .exe_host_beats        (exe_host_beats),
      .fabric_req_perf       (fabric_req_perf),
      .host_intake_pending   (host_intake_pending)
  );

  uaru_table_writer u_table_writer (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_writer_start     (seq_writer_start),
      .seq_writer_cmd       (seq_writer_cmd),
      .writer_seq_done      (writer_seq_done),
      .writer_seq_status    (writer_seq_status),
      .writer_seq_data      (writer_seq_data),
      .writer_cpl_read_valid(writer_cpl_read_valid),
      .writer_cpl_read_data (writer_cpl_read_data),
      .host_fabric_req_valid(host_fabric_req_valid),
      .host_fabric_req      (host_fabric_req),
      .fabric_host_req_ready(fabric_host_req_ready),
      .fabric_req_perf      (fabric_req_perf),
      .fabric_req_rsp       (fabric_req_rsp)
  );

  // COMPLETIONS
  // Only the running command's executor returns read data
  always_comb begin
    any_cpl_read_valid = writer_cpl_read_valid;
    any_cpl_read_data  = writer_cpl_read_valid ? writer_cpl_read_data : '0;
    for (int unsigned index = 0; index < NumExecutor; index++) begin
      any_cpl_read_valid = any_cpl_read_valid | exe_cpl_read_valid[index];
      if (exe_cpl_read_valid[index])
        any_cpl_read_data = any_cpl_read_data | exe_cpl_read_data[index];
    end
  end

  uaru_cpl_stream #(
      .QueueDepth(CplQueueDepth)
  ) u_cpl_stream (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cpl_seq_slot_free     (cpl_seq_slot_free),
      .cpl_seq_read_free     (cpl_seq_read_free),
      .seq_cpl_reserve       (seq_cpl_reserve),
      .seq_cpl_reserve_read  (seq_cpl_reserve_read),
      .seq_cpl_push          (seq_cpl_push),
      .seq_cpl_header        (seq_cpl_header),
      .seq_cpl_wait          (seq_cpl_wait),
      .seq_cpl_wait_seq      (seq_cpl_wait_seq),
      .writer_cpl_read_valid (any_cpl_read_valid),
      .writer_cpl_read_data  (any_cpl_read_data),
      .fabric_req_retired_seq(fabric_req_retired_seq),
      .m_cpl_axis_tvalid     (m_cpl_axis_tvalid),
      .m_cpl_axis_tready     (m_cpl_axis_tready),
      .m_cpl_axis_tdata      (m_cpl_axis_tdata),
      .m_cpl_axis_tlast      (m_cpl_axis_tlast),
      .cpl_csr_sent          (cpl_csr_sent),
      .cpl_csr_bad_sent      (cpl_csr_bad_sent),
      .cpl_csr_stalled       (cpl_csr_stalled)
  );

  // REGISTERS
  uaru_csr_block u_csr_block (
      .clk                         (clk),
      .rst_n                       (rst_n),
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
      .fabric_init_done            (fabric_init_done),
      .fabric_csr_init_progress    (fabric_csr_init_progress),
      .seq_csr_busy                (host_intake_pending),
      .cpl_csr_stalled             (cpl_csr_stalled),
      .route_csr_alloc_free        (route_csr_alloc_free),
      .route_csr_host_routes       (route_csr_host_routes),
      .route_csr_lp_routes         (route_csr_lp_routes),
      .route_csr_cuckoo_moves      (route_csr_cuckoo_moves),
      .intake_csr_acl_version      (intake_csr_acl_version),
      .scrub_csr_position          (scrub_csr_position),
      .scrub_csr_passes            (scrub_csr_passes),
      .intake_csr_key_accepted     (intake_csr_key_accepted),
      .intake_csr_bubble_forced    (intake_csr_bubble_forced),
      .output_csr_result_sent      (output_csr_result_sent),
      .parser_csr_cmd_received     (parser_csr_cmd_received),
      .cpl_csr_sent                (cpl_csr_sent),
      .cpl_csr_bad_sent            (cpl_csr_bad_sent),
      .csr_fabric_errlog_pop       (csr_fabric_errlog_pop),
      .csr_fabric_errlog_pop_sel   (csr_fabric_errlog_pop_sel),
      .csr_fabric_errlog_clear     (csr_fabric_errlog_clear),
      .fabric_csr_errlog_entry     (fabric_csr_errlog_entry),
      .fabric_csr_errlog_status    (fabric_csr_errlog_status),
      .fabric_csr_ecc_corrected    (fabric_csr_ecc_corrected),
      .fabric_csr_ecc_uncorrectable(fabric_csr_ecc_uncorrectable),
      .fabric_csr_irq_corrected    (fabric_csr_irq_corrected),
      .fabric_csr_irq_uncorrectable(fabric_csr_irq_uncorrectable),
      .fabric_csr_irq_overflow     (fabric_csr_irq_overflow),
      .csr_intake_profile          (csr_intake_profile),
      .csr_route_move_limit        (csr_route_move_limit),
      .csr_route_bucket_budget     (csr_route_bucket_budget),
      .csr_scrub_enable            (csr_scrub_enable),
      .csr_scrub_interval          (csr_scrub_interval),
      .csr_scrub_timer             (csr_scrub_timer)
  );

endmodule
