// Register file transfer, read hold, event counter and interrupt checks.
module uaru_csr_block_sva
  import uaru_pkg::*;
#(
    parameter int unsigned EventCounterW = 64,
    parameter int unsigned WordW = 32,
    parameter int unsigned IrqW = 4,
    parameter int unsigned MoveLimitW = 4,
    parameter int unsigned BucketBudgetW = 8
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            live_q,
    input logic                            s_csr_axil_awready,
    input logic                            s_csr_axil_wready,
    input logic                            s_csr_axil_arvalid,
    input logic                            s_csr_axil_arready,
    input logic        [     CsrAddrW-1:0] s_csr_axil_araddr,
    input logic                            s_csr_axil_rvalid,
    input logic                            s_csr_axil_rready,
    input logic        [     CsrDataW-1:0] s_csr_axil_rdata,
    input logic                            aw_held_q,
    input logic        [     CsrAddrW-1:2] write_word,
    input logic                            write_byte0_strobe,
    input logic                            w_held_q,
    input logic                            s_csr_axil_bvalid,
    input logic                            write_fire,
    input logic                            read_fire,
    input logic                            ar_held_q,
    input logic        [     CsrAddrW-1:0] ar_addr_q,
    input logic                            output_csr_result_sent,
    input logic                            result_sent_q,
    input logic        [EventCounterW-1:0] keys_q,
    input logic        [        WordW-1:0] keys_hi_q,
    input logic        [EventCounterW-1:0] results_q,
    input logic        [        WordW-1:0] results_hi_q,
    input logic                            intake_csr_bubble_forced,
    input logic                            parser_csr_cmd_received,
    input logic                            cpl_csr_sent,
    input logic        [        WordW-1:0] bubbles_q,
    input logic        [        WordW-1:0] commands_q,
    input logic        [        WordW-1:0] completions_q,
    input logic                            irq,
    input logic        [         IrqW-1:0] irq_status_q,
    input logic        [         IrqW-1:0] irq_enable_q,
    input logic                            seq_csr_busy,
    input logic        [   MoveLimitW-1:0] move_limit_q,
    input logic        [BucketBudgetW-1:0] bucket_budget_q,
    input logic        [   MoveLimitW-1:0] csr_route_move_limit,
    input logic        [BucketBudgetW-1:0] csr_route_bucket_budget,
    input logic                            csr_fabric_errlog_pop,
    input logic                            csr_fabric_errlog_clear,
    input logic        [EventCounterW-1:0] fabric_csr_errlog_entry,
    input logic                            errlog_entry0_read,
    input errlog_sel_e                     errlog_view_q,
    input logic        [        WordW-1:0] errlog_high_q
);

  logic keys_lo_read;
  logic results_lo_read;
  logic errlog_entry1_read;
  logic errlog_pop_write;
  logic errlog_end;
  /* verilator lint_off UNUSEDSIGNAL */
  errlog_entry_t errlog_snapshot;  // upper half only
  /* verilator lint_on UNUSEDSIGNAL */

  assign keys_lo_read = ar_held_q && {ar_addr_q[CsrAddrW-1:2], 2'b00} == CsrKeysLo;
  assign results_lo_read = ar_held_q && {ar_addr_q[CsrAddrW-1:2], 2'b00} == CsrResultsLo;
  assign errlog_entry1_read = ar_held_q && {ar_addr_q[CsrAddrW-1:2], 2'b00} == CsrErrLogEntry1;
  assign errlog_pop_write = write_fire && {write_word, 2'b00} == CsrErrLogPop;
  assign errlog_end = csr_fabric_errlog_pop || csr_fabric_errlog_clear;
  assign errlog_snapshot = errlog_entry_t'({errlog_high_q, 32'd0});

  // Lint sees the reset as both synchronous and asynchronous once it
  // is sampled by a disable condition.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n)
    !live_q |-> !s_csr_axil_awready && !s_csr_axil_wready && !s_csr_axil_arready);
  assert property (@(posedge clk) disable iff (!rst_n) write_fire |-> aw_held_q && w_held_q);
  assert property (@(posedge clk) disable iff (!rst_n) write_fire |=> s_csr_axil_bvalid);
  assert property (@(posedge clk) disable iff (!rst_n) live_q && $past(
      live_q
  ) |-> irq == |(irq_status_q & $past(
      irq_enable_q
  )));

  // READ HOLD
  assert property (@(posedge clk) disable iff (!rst_n) read_fire == (s_csr_axil_arvalid &&
                                                                     s_csr_axil_arready));
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_held_q || s_csr_axil_rvalid |-> !s_csr_axil_arready);
  assert property (@(posedge clk) disable iff (!rst_n) !(ar_held_q && s_csr_axil_rvalid));
  assert property (@(posedge clk) disable iff (!rst_n)
    read_fire |=> ar_held_q && !s_csr_axil_rvalid && ar_addr_q == $past(
      s_csr_axil_araddr
  ));
  assert property (@(posedge clk) disable iff (!rst_n) ar_held_q |=> !ar_held_q && s_csr_axil_rvalid);
  assert property (@(posedge clk) disable iff (!rst_n) !s_csr_axil_rvalid |=> !s_csr_axil_rvalid ||
                                                                              $past(
      ar_held_q
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    s_csr_axil_rvalid && !s_csr_axil_rready |=> s_csr_axil_rvalid && $stable(
      s_csr_axil_rdata
  ));

  // EVENT COUNTER PIPELINE
  // The low half goes out and the high half is latched from the same value.
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> result_sent_q == $past(
      output_csr_result_sent
  ));
  assert property (@(posedge clk) disable iff (!rst_n) keys_lo_read |=> keys_hi_q == $past(
      keys_q[EventCounterW-1:WordW]
  ) && s_csr_axil_rdata == $past(
      keys_q[WordW-1:0]
  ));
  assert property (@(posedge clk) disable iff (!rst_n) results_lo_read |=> results_hi_q == $past(
      results_q[EventCounterW-1:WordW]
  ) && s_csr_axil_rdata == $past(
      results_q[WordW-1:0]
  ));
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> results_q == $past(
      results_q
  ) + EventCounterW'($past(
      result_sent_q
  )));
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> bubbles_q == $past(
      bubbles_q
  ) + WordW'($past(
      intake_csr_bubble_forced
  )));
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> commands_q == $past(
      commands_q
  ) + WordW'($past(
      parser_csr_cmd_received
  )));
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> completions_q == $past(
      completions_q
  ) + WordW'($past(
      cpl_csr_sent
  )));
  assert property (@(posedge clk) disable iff (!rst_n) !keys_lo_read |=> $stable(keys_hi_q));
  assert property (@(posedge clk) disable iff (!rst_n) !results_lo_read |=> $stable(results_hi_q));

  // HOST TABLE LIMITS
  // The route engine sees a copy that only moves while no command executes.
  assert property (@(posedge clk) disable iff (!rst_n) seq_csr_busy |=> $stable(
      csr_route_move_limit
  ) && $stable(
      csr_route_bucket_budget
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    !seq_csr_busy |=> csr_route_move_limit == $past(
      move_limit_q
  ) && csr_route_bucket_budget == $past(
      bucket_budget_q
  ));

  // ERROR LOG SNAPSHOT
  // The snapshot holds the upper half of the entry that ERRLOG_ENTRY0 returned
  // and its log until a pop or clear.
  assert property (@(posedge clk) disable iff (!rst_n) csr_fabric_errlog_pop |-> $past(
      errlog_pop_write && write_byte0_strobe
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    errlog_pop_write && !write_byte0_strobe |=> !csr_fabric_errlog_pop);
  assert property (@(posedge clk) disable iff (!rst_n)
    errlog_entry0_read && !errlog_end |=> errlog_high_q == $past(
      fabric_csr_errlog_entry[63:32]
  ) && errlog_view_q != ERRLOG_SHOWN);
  assert property (@(posedge clk) disable iff (!rst_n)
    errlog_entry0_read && !errlog_end |=> s_csr_axil_rdata == $past(
      fabric_csr_errlog_entry[31:0]
  ));
  assert property (@(posedge clk) disable iff (!rst_n) !errlog_entry0_read |=> $stable(
      errlog_high_q
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    !errlog_entry0_read && !errlog_end |=> $stable(
      errlog_view_q
  ));
  assert property (@(posedge clk) disable iff (!rst_n) errlog_end |=> errlog_view_q == ERRLOG_SHOWN);
  assert property (@(posedge clk) disable iff (!rst_n)
    errlog_entry1_read && errlog_view_q != ERRLOG_SHOWN |=> s_csr_axil_rdata == $past(
      errlog_high_q
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    errlog_view_q == ERRLOG_NONE |-> errlog_snapshot.repeat_count == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
    errlog_view_q == ERRLOG_UNCORR || errlog_view_q == ERRLOG_CORR |->
      errlog_snapshot.repeat_count != '0 &&
      errlog_snapshot.uncorr == (errlog_view_q == ERRLOG_UNCORR));
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind uaru_csr_block uaru_csr_block_sva #(
    .EventCounterW(EventCounterW),
    .WordW        (WordW),
    .IrqW         (IrqW)
) u_csr_block_sva (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .live_q                  (live_q),
    .s_csr_axil_awready      (s_csr_axil_awready),
    .s_csr_axil_wready       (s_csr_axil_wready),
    .s_csr_axil_arvalid      (s_csr_axil_arvalid),
    .s_csr_axil_arready      (s_csr_axil_arready),
    .s_csr_axil_araddr       (s_csr_axil_araddr),
    .s_csr_axil_rvalid       (s_csr_axil_rvalid),
    .s_csr_axil_rready       (s_csr_axil_rready),
    .s_csr_axil_rdata        (s_csr_axil_rdata),
    .aw_held_q               (aw_held_q),
    .write_word              (aw_addr_q[CsrAddrW-1:2]),
    .write_byte0_strobe      (w_strb_q[0]),
    .w_held_q                (w_held_q),
    .s_csr_axil_bvalid       (s_csr_axil_bvalid),
    .write_fire              (write_fire),
    .read_fire               (read_fire),
    .ar_held_q               (ar_held_q),
    .ar_addr_q               (ar_addr_q),
    .output_csr_result_sent  (output_csr_result_sent),
    .result_sent_q           (result_sent_q),
    .keys_q                  (keys_q),
    .keys_hi_q               (keys_hi_q),
    .results_q               (results_q),
    .results_hi_q            (results_hi_q),
    .intake_csr_bubble_forced(intake_csr_bubble_forced),
    .parser_csr_cmd_received (parser_csr_cmd_received),
    .cpl_csr_sent            (cpl_csr_sent),
    .bubbles_q               (bubbles_q),
    .commands_q              (commands_q),
    .completions_q           (completions_q),
    .irq                     (irq),
    .irq_status_q            (irq_status_q),
    .irq_enable_q            (irq_enable_q),
    .seq_csr_busy            (seq_csr_busy),
    .move_limit_q            (move_limit_q),
    .bucket_budget_q         (bucket_budget_q),
    .csr_route_move_limit    (csr_route_move_limit),
    .csr_route_bucket_budget (csr_route_bucket_budget),
    .csr_fabric_errlog_pop   (csr_fabric_errlog_pop),
    .csr_fabric_errlog_clear (csr_fabric_errlog_clear),
    .fabric_csr_errlog_entry (fabric_csr_errlog_entry),
    .errlog_entry0_read      (errlog_entry0_read),
    .errlog_view_q           (errlog_view_q),
    .errlog_high_q           (errlog_high_q)
);
