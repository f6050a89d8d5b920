// uaru_fabric with its unpacked array ports flattened for the testbench.
module tb_fabric
  import uaru_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic        [                   NumRequester-1:0] req_fabric_valid,
    input  logic        [NumRequester*$bits(maint_req_t)-1:0] req_fabric_req_flat,
    output logic        [                   NumRequester-1:0] fabric_req_ready,
    output maint_perf_t                                       fabric_req_perf,
    output maint_rsp_t                                        fabric_req_rsp,
    output logic        [                     BubbleSeqW-1:0] fabric_req_retired_seq,
    output logic                                              fabric_intake_queue_busy,
    output maint_head_t                                       fabric_ram_head,
    output init_bus_t                                         fabric_ram_init,
    input  maint_done_t                                       ram_fabric_done,
    input  maint_rsp_t                                        ram_fabric_rsp,
    input  logic        [  NumEccPort*$bits(ecc_event_t)-1:0] ram_fabric_ecc_flat,
    input  slot_t                                             intake_fabric_slot_s1,
    input  slot_t                                             output_fabric_slot_retire,
    input  logic                                              update_fabric_ready,
    output logic                                              fabric_init_done,
    output logic        [                               31:0] fabric_csr_init_progress,
    input  logic                                              csr_fabric_errlog_pop,
    input  errlog_sel_e                                       csr_fabric_errlog_pop_sel,
    input  logic                                              csr_fabric_errlog_clear,
    output logic        [                               63:0] fabric_csr_errlog_entry,
    output logic        [                               31:0] fabric_csr_errlog_status,
    output logic        [                               31:0] fabric_csr_ecc_corrected,
    output logic        [                               31:0] fabric_csr_ecc_uncorrectable,
    output logic                                              fabric_csr_irq_corrected,
    output logic                                              fabric_csr_irq_uncorrectable,
    output logic                                              fabric_csr_irq_overflow
);

  maint_req_t req_fabric_req[NumRequester];
  ecc_event_t ram_fabric_ecc[  NumEccPort];

  for (genvar i = 0; i < NumRequester; i++) begin : gen_requester
    assign req_fabric_req[i] = req_fabric_req_flat[i*$bits(maint_req_t)+:$bits(maint_req_t)];
  end

  for (genvar i = 0; i < NumEccPort; i++) begin : gen_ecc
    assign ram_fabric_ecc[i] = ram_fabric_ecc_flat[i*$bits(ecc_event_t)+:$bits(ecc_event_t)];
  end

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
      .output_fabric_slot_retire   (output_fabric_slot_retire),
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

endmodule
