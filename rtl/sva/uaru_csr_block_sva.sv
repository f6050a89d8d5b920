// Register file transfer and interrupt checks.
module uaru_csr_block_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       live_q,
    input logic       s_csr_axil_awready,
    input logic       s_csr_axil_wready,
    input logic       s_csr_axil_arready,
    input logic       aw_held_q,
    input logic       w_held_q,
    input logic       s_csr_axil_bvalid,
    input logic       write_fire,
    input logic       irq,
    input logic [3:0] irq_status_q,
    input logic [3:0] irq_enable_q
);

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
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind uaru_csr_block uaru_csr_block_sva u_csr_block_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .live_q            (live_q),
    .s_csr_axil_awready(s_csr_axil_awready),
    .s_csr_axil_wready (s_csr_axil_wready),
    .s_csr_axil_arready(s_csr_axil_arready),
    .aw_held_q         (aw_held_q),
    .w_held_q          (w_held_q),
    .s_csr_axil_bvalid (s_csr_axil_bvalid),
    .write_fire        (write_fire),
    .irq               (irq),
    .irq_status_q      (irq_status_q),
    .irq_enable_q      (irq_enable_q)
);
