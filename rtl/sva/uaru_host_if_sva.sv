// Port handshake checks of the host interface.
module uaru_host_if_sva
  import uaru_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_cmd_axis_tvalid,
    input logic                      s_cmd_axis_tready,
    input logic       [CmdAxisW-1:0] s_cmd_axis_tdata,
    input logic                      s_cmd_axis_tlast,
    input logic                      m_cpl_axis_tvalid,
    input logic                      m_cpl_axis_tready,
    input logic       [CplAxisW-1:0] m_cpl_axis_tdata,
    input logic                      m_cpl_axis_tlast,
    input logic                      s_csr_axil_awvalid,
    input logic                      s_csr_axil_awready,
    input logic       [CsrAddrW-1:0] s_csr_axil_awaddr,
    input logic                      s_csr_axil_wvalid,
    input logic                      s_csr_axil_wready,
    input logic       [CsrDataW-1:0] s_csr_axil_wdata,
    input logic       [         3:0] s_csr_axil_wstrb,
    input logic                      s_csr_axil_bvalid,
    input logic                      s_csr_axil_bready,
    input logic       [         1:0] s_csr_axil_bresp,
    input logic                      s_csr_axil_arvalid,
    input logic                      s_csr_axil_arready,
    input logic       [CsrAddrW-1:0] s_csr_axil_araddr,
    input logic                      s_csr_axil_rvalid,
    input logic                      s_csr_axil_rready,
    input logic       [CsrDataW-1:0] s_csr_axil_rdata,
    input logic       [         1:0] s_csr_axil_rresp,
    input logic                      host_fabric_req_valid,
    input maint_req_t                host_fabric_req,
    input logic                      fabric_host_req_ready,
    input logic                      host_route_cmd_valid,
    input cmd_t                      host_route_cmd,
    input logic                      route_host_cmd_ready,
    input logic                      fabric_init_done,
    input logic                      parser_csr_cmd_received,
    input logic                      cpl_csr_sent,
    input logic       [         3:0] csr_irq_status
);

  // Lint sees the reset as both synchronous and asynchronous once it
  // is sampled by a disable condition.
  /* verilator lint_off SYNCASYNCNET */
  localparam int unsigned OutstandingW = 8;

  localparam int unsigned IrqBadCommand = 3;
  localparam int unsigned RecordDepth = 4;  // writes accepted ahead of their effect
  localparam int unsigned RecordPtrW = $clog2(RecordDepth);
  localparam int unsigned RecordCountW = $clog2(RecordDepth + 1);

  logic [OutstandingW-1:0] outstanding_q;
  logic                    cmd_end;
  logic                    cpl_end;
  logic                    bad_end;
  logic                    aw_fire;
  logic                    w_fire;
  logic                    write_effect;
  logic [    CsrAddrW-1:2] aw_word_q     [RecordDepth];
  logic [ RecordDepth-1:0] w_bad_bit_q;
  logic [  RecordPtrW-1:0] aw_ptr_q;
  logic [  RecordPtrW-1:0] w_ptr_q;
  logic [  RecordPtrW-1:0] effect_ptr_q;
  logic [RecordCountW-1:0] aw_count_q;
  logic [RecordCountW-1:0] w_count_q;
  logic                    irq_bad_clear;

  // COMMAND STREAM
  assert property (@(posedge clk) disable iff (!rst_n)
    s_cmd_axis_tvalid && !s_cmd_axis_tready |=> s_cmd_axis_tvalid);
  assert property (@(posedge clk) disable iff (!rst_n)
    s_cmd_axis_tvalid && !s_cmd_axis_tready |=>
      $stable(
      s_cmd_axis_tdata
  ) && $stable(
      s_cmd_axis_tlast
  ));
  assert property (@(posedge clk) disable iff (!rst_n) s_cmd_axis_tready |-> $past(
      fabric_init_done
  ));

  // COMPLETION STREAM
  assert property (@(posedge clk) disable iff (!rst_n)
    m_cpl_axis_tvalid && !m_cpl_axis_tready |=> m_cpl_axis_tvalid);
  assert property (@(posedge clk) disable iff (!rst_n)
    m_cpl_axis_tvalid && !m_cpl_axis_tready |=>
      $stable(
      m_cpl_axis_tdata
  ) && $stable(
      m_cpl_axis_tlast
  ));

  // One completion per command, never ahead of it
  assign cmd_end = s_cmd_axis_tvalid && s_cmd_axis_tready && s_cmd_axis_tlast;
  assign cpl_end = m_cpl_axis_tvalid && m_cpl_axis_tready && m_cpl_axis_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding_q <= '0;
    else if (cmd_end != cpl_end)
      outstanding_q <= cmd_end ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) cpl_end |-> outstanding_q != '0);

  // The command and completion counters see each last beat one clock later
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> parser_csr_cmd_received == $past(
      cmd_end
  ));
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> cpl_csr_sent == $past(
      cpl_end
  ));
  assert property (@(posedge clk) disable iff (!rst_n) m_cpl_axis_tvalid |-> outstanding_q != '0);

  // AXI4-LITE
  assert property (@(posedge clk) disable iff (!rst_n)
    s_csr_axil_awvalid && !s_csr_axil_awready |=> s_csr_axil_awvalid &&
      $stable(
      s_csr_axil_awaddr
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    s_csr_axil_wvalid && !s_csr_axil_wready |=> s_csr_axil_wvalid &&
      $stable(
      s_csr_axil_wdata
  ) && $stable(
      s_csr_axil_wstrb
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    s_csr_axil_arvalid && !s_csr_axil_arready |=> s_csr_axil_arvalid &&
      $stable(
      s_csr_axil_araddr
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    s_csr_axil_bvalid && !s_csr_axil_bready |=> s_csr_axil_bvalid && $stable(
      s_csr_axil_bresp
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    s_csr_axil_rvalid && !s_csr_axil_rready |=> s_csr_axil_rvalid &&
      $stable(
      s_csr_axil_rdata
  ) && $stable(
      s_csr_axil_rresp
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    s_csr_axil_bresp != 2'b01 && s_csr_axil_bresp != 2'b11);
  assert property (@(posedge clk) disable iff (!rst_n)
    s_csr_axil_rresp != 2'b01 && s_csr_axil_rresp != 2'b11);

  // WRITE RECORD
  // AW and W handshakes pair up in order, and either channel can run ahead of
  // the other by several writes. Each write takes effect in the first cycle
  // after both its handshakes in which no B response is pending.
  assign aw_fire = s_csr_axil_awvalid && s_csr_axil_awready;
  assign w_fire = s_csr_axil_wvalid && s_csr_axil_wready;
  assign write_effect = aw_count_q != '0 && w_count_q != '0 && !s_csr_axil_bvalid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ptr_q   <= '0;
      aw_count_q <= '0;
    end else if (aw_fire || write_effect) begin
      if (aw_fire) aw_ptr_q <= aw_ptr_q + 1'b1;
      if (aw_fire != write_effect) aw_count_q <= aw_fire ? aw_count_q + 1'b1 : aw_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_ptr_q   <= '0;
      w_count_q <= '0;
    end else if (w_fire || write_effect) begin
      if (w_fire) w_ptr_q <= w_ptr_q + 1'b1;
      if (w_fire != write_effect) w_count_q <= w_fire ? w_count_q + 1'b1 : w_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) effect_ptr_q <= '0;
    else if (write_effect) effect_ptr_q <= effect_ptr_q + 1'b1;
  end

  // Entries are read only after their handshake has written them
  always_ff @(posedge clk) begin
    if (aw_fire) aw_word_q[aw_ptr_q] <= s_csr_axil_awaddr[CsrAddrW-1:2];
  end

  always_ff @(posedge clk) begin
    if (w_fire) w_bad_bit_q[w_ptr_q] <= s_csr_axil_wstrb[0] && s_csr_axil_wdata[IrqBadCommand];
  end

  // Record depth, a limit of this checker and not of the port
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_fire |-> aw_count_q != RecordCountW'(RecordDepth));
  assert property (@(posedge clk) disable iff (!rst_n)
    w_fire |-> w_count_q != RecordCountW'(RecordDepth));

  // B rises exactly after each effect and falls after its transfer
  assert property (@(posedge clk) disable iff (!rst_n) write_effect |=> s_csr_axil_bvalid);
  assert property (@(posedge clk) disable iff (!rst_n)
    !write_effect && !s_csr_axil_bvalid |=> !s_csr_axil_bvalid);
  assert property (@(posedge clk) disable iff (!rst_n)
    s_csr_axil_bvalid && s_csr_axil_bready |=> !s_csr_axil_bvalid);

  // BAD-COMMAND INTERRUPT
  uaru_cpl_status_sva u_cpl_status (
      .clk              (clk),
      .rst_n            (rst_n),
      .m_cpl_axis_tvalid(m_cpl_axis_tvalid),
      .m_cpl_axis_tready(m_cpl_axis_tready),
      .m_cpl_axis_tdata (m_cpl_axis_tdata),
      .m_cpl_axis_tlast (m_cpl_axis_tlast),
      .cpl_bad_end      (bad_end)
  );

  // Address bits 1:0 do not select the word on the 32-bit bus
  assign irq_bad_clear = write_effect && {aw_word_q[effect_ptr_q], 2'b00} == CsrIrqStatus &&
      w_bad_bit_q[effect_ptr_q];

  // IRQ_STATUS bit 3 is set by the edge that hands over the last beat, and only by it
  assert property (@(posedge clk) disable iff (!rst_n) bad_end |=> csr_irq_status[IrqBadCommand]);
  assert property (@(posedge clk) disable iff (!rst_n)
    !bad_end && !csr_irq_status[IrqBadCommand] |=> !csr_irq_status[IrqBadCommand]);

  // A W1C clears the bit unless a handover sets it in the same cycle
  assert property (@(posedge clk) disable iff (!rst_n)
    irq_bad_clear && !bad_end |=> !csr_irq_status[IrqBadCommand]);
  assert property (@(posedge clk) disable iff (!rst_n)
    !irq_bad_clear && csr_irq_status[IrqBadCommand] |=> csr_irq_status[IrqBadCommand]);

  // MAINTENANCE REQUEST
  assert property (@(posedge clk) disable iff (!rst_n)
    host_fabric_req_valid && !fabric_host_req_ready |=> host_fabric_req_valid &&
      $stable(
      host_fabric_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    host_fabric_req_valid |-> host_fabric_req.requester == REQ_HOST);

  // ROUTE COMMAND
  assert property (@(posedge clk) disable iff (!rst_n)
    host_route_cmd_valid && !route_host_cmd_ready |=> host_route_cmd_valid &&
      $stable(
      host_route_cmd
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    host_route_cmd_valid |-> host_route_cmd.opcode inside {OP_ROUTE_ADD, OP_ROUTE_DEL,
      OP_ROUTE_MOD});
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind uaru_host_if uaru_host_if_sva u_host_if_sva (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .s_cmd_axis_tvalid      (s_cmd_axis_tvalid),
    .s_cmd_axis_tready      (s_cmd_axis_tready),
    .s_cmd_axis_tdata       (s_cmd_axis_tdata),
    .s_cmd_axis_tlast       (s_cmd_axis_tlast),
    .m_cpl_axis_tvalid      (m_cpl_axis_tvalid),
    .m_cpl_axis_tready      (m_cpl_axis_tready),
    .m_cpl_axis_tdata       (m_cpl_axis_tdata),
    .m_cpl_axis_tlast       (m_cpl_axis_tlast),
    .s_csr_axil_awvalid     (s_csr_axil_awvalid),
    .s_csr_axil_awready     (s_csr_axil_awready),
    .s_csr_axil_awaddr      (s_csr_axil_awaddr),
    .s_csr_axil_wvalid      (s_csr_axil_wvalid),
    .s_csr_axil_wready      (s_csr_axil_wready),
    .s_csr_axil_wdata       (s_csr_axil_wdata),
    .s_csr_axil_wstrb       (s_csr_axil_wstrb),
    .s_csr_axil_bvalid      (s_csr_axil_bvalid),
    .s_csr_axil_bready      (s_csr_axil_bready),
    .s_csr_axil_bresp       (s_csr_axil_bresp),
    .s_csr_axil_arvalid     (s_csr_axil_arvalid),
    .s_csr_axil_arready     (s_csr_axil_arready),
    .s_csr_axil_araddr      (s_csr_axil_araddr),
    .s_csr_axil_rvalid      (s_csr_axil_rvalid),
    .s_csr_axil_rready      (s_csr_axil_rready),
    .s_csr_axil_rdata       (s_csr_axil_rdata),
    .s_csr_axil_rresp       (s_csr_axil_rresp),
    .host_fabric_req_valid  (host_fabric_req_valid),
    .host_fabric_req        (host_fabric_req),
    .fabric_host_req_ready  (fabric_host_req_ready),
    .host_route_cmd_valid   (host_route_cmd_valid),
    .host_route_cmd         (host_route_cmd),
    .route_host_cmd_ready   (route_host_cmd_ready),
    .fabric_init_done       (fabric_init_done),
    .parser_csr_cmd_received(parser_csr_cmd_received),
    .cpl_csr_sent           (cpl_csr_sent),
    .csr_irq_status         (u_csr_block.irq_status_q)
);
