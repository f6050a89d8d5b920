// Error log view and pop routing checks.
module uaru_error_log_sva
  import uaru_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               csr_fabric_errlog_pop,
    input errlog_sel_e        csr_fabric_errlog_pop_sel,
    input logic        [63:0] fabric_csr_errlog_entry,
    input logic               uncorr_empty,
    input logic               corr_empty,
    input logic               uncorr_pop_head,
    input logic               corr_pop_head
);

  /* verilator lint_off UNUSEDSIGNAL */
  errlog_entry_t shown;  // type and repeat count only
  /* verilator lint_on UNUSEDSIGNAL */

  assign shown = errlog_entry_t'(fabric_csr_errlog_entry);

  // Lint sees the reset as both synchronous and asynchronous once it
  // is sampled by a disable condition.
  /* verilator lint_off SYNCASYNCNET */

  // ENTRY SHOWN
  // The register file tells the logs apart by the type bit and an empty view
  // by a zero repeat count.
  assert property (@(posedge clk) disable iff (!rst_n)
    !uncorr_empty |-> shown.uncorr && shown.repeat_count != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
    uncorr_empty && !corr_empty |-> !shown.uncorr && shown.repeat_count != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
    uncorr_empty && corr_empty |-> fabric_csr_errlog_entry == '0);

  // POP ROUTING
  // A snapshot names a log that still holds its entry, because only a pop or
  // a clear removes one and both end the snapshot.
  assert property (@(posedge clk) disable iff (!rst_n)
    !csr_fabric_errlog_pop |-> !uncorr_pop_head && !corr_pop_head);
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_fabric_errlog_pop && csr_fabric_errlog_pop_sel == ERRLOG_UNCORR |->
      !uncorr_empty && uncorr_pop_head && !corr_pop_head);
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_fabric_errlog_pop && csr_fabric_errlog_pop_sel == ERRLOG_CORR |->
      !corr_empty && corr_pop_head && !uncorr_pop_head);
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_fabric_errlog_pop && csr_fabric_errlog_pop_sel == ERRLOG_NONE |->
      !uncorr_pop_head && !corr_pop_head);
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_fabric_errlog_pop && csr_fabric_errlog_pop_sel == ERRLOG_SHOWN |->
      uncorr_pop_head == !uncorr_empty && corr_pop_head == (uncorr_empty && !corr_empty));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind uaru_error_log uaru_error_log_sva u_uaru_error_log_sva (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .csr_fabric_errlog_pop    (csr_fabric_errlog_pop),
    .csr_fabric_errlog_pop_sel(csr_fabric_errlog_pop_sel),
    .fabric_csr_errlog_entry  (fabric_csr_errlog_entry),
    .uncorr_empty             (uncorr_empty),
    .corr_empty               (corr_empty),
    .uncorr_pop_head          (u_uncorr_queue.pop_head),
    .corr_pop_head            (u_corr_queue.pop_head)
);
