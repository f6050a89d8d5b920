// Memory fabric: maintenance arbiter, init engine and error log.
module uaru_fabric
  import uaru_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // requesters (index = requester_e)
    input  logic        [NumRequester-1:0] req_fabric_valid,
    input  maint_req_t                     req_fabric_req              [NumRequester],
    output logic        [NumRequester-1:0] fabric_req_ready,
    output maint_perf_t                    fabric_req_perf,
    output maint_rsp_t                     fabric_req_rsp,
    output logic        [  BubbleSeqW-1:0] fabric_req_retired_seq,
    output logic                           fabric_intake_queue_busy,
    // memories
    output maint_head_t                    fabric_ram_head,
    output init_bus_t                      fabric_ram_init,
    input  maint_done_t                    ram_fabric_done,
    input  maint_rsp_t                     ram_fabric_rsp,
    input  ecc_event_t                     ram_fabric_ecc              [  NumEccPort],
    // pipeline taps
    input  slot_t                          intake_fabric_slot_s1,
    input  slot_t                          output_fabric_slot_retire,
    // init
    input  logic                           update_fabric_ready,
    output logic                           fabric_init_done,
    output logic        [            31:0] fabric_csr_init_progress,
    // error log and counters
    input  logic                           csr_fabric_errlog_pop,
    input  errlog_sel_e                    csr_fabric_errlog_pop_sel,
    input  logic                           csr_fabric_errlog_clear,
    output logic        [            63:0] fabric_csr_errlog_entry,
    output logic        [            31:0] fabric_csr_errlog_status,
    output logic        [            31:0] fabric_csr_ecc_corrected,
    output logic        [            31:0] fabric_csr_ecc_uncorrectable,
    output logic                           fabric_csr_irq_corrected,
    output logic                           fabric_csr_irq_uncorrectable,
    output logic                           fabric_csr_irq_overflow
);

  uaru_maint_arbiter u_arbiter (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .req_fabric_valid         (req_fabric_valid),
      .req_fabric_req           (req_fabric_req),
      .fabric_req_ready         (fabric_req_ready),
      .fabric_req_perf          (fabric_req_perf),
      .fabric_req_rsp           (fabric_req_rsp),
      .fabric_req_retired_seq   (fabric_req_retired_seq),
      .fabric_intake_queue_busy (fabric_intake_queue_busy),
      .fabric_ram_head          (fabric_ram_head),
      .ram_fabric_done          (ram_fabric_done),
      .ram_fabric_rsp           (ram_fabric_rsp),
      .intake_fabric_slot_s1    (intake_fabric_slot_s1),
      .output_fabric_slot_retire(output_fabric_slot_retire)
  );

  uaru_init_engine u_init_engine (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .update_fabric_ready     (update_fabric_ready),
      .fabric_ram_init         (fabric_ram_init),
      .fabric_init_done        (fabric_init_done),
      .fabric_csr_init_progress(fabric_csr_init_progress)
  );

  uaru_error_log u_error_log (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .ram_fabric_ecc              (ram_fabric_ecc),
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
