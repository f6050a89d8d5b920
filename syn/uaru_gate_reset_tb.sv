// Reset check of the synthesized uaru_top netlist, started from X in Icarus.
`timescale 1ns / 1ps
module uaru_gate_reset_tb;

  localparam int unsigned KeyAxisW = 512;
  localparam int unsigned ResultAxisW = 128;
  localparam int unsigned CmdAxisW = 128;
  localparam int unsigned CplAxisW = 128;
  localparam int unsigned CsrAddrW = 12;
  localparam int unsigned CsrDataW = 32;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned CheckCycles = 200;
  localparam int unsigned NumControl = 12;

  logic                   clk;
  logic                   rst_n;
  logic                   s_key_axis_tvalid;
  logic                   s_key_axis_tready;
  logic [   KeyAxisW-1:0] s_key_axis_tdata;
  logic                   s_key_axis_tlast;
  logic                   m_result_axis_tvalid;
  logic                   m_result_axis_tready;
  logic [ResultAxisW-1:0] m_result_axis_tdata;
  logic                   m_result_axis_tlast;
  logic                   s_cmd_axis_tvalid;
  logic                   s_cmd_axis_tready;
  logic [   CmdAxisW-1:0] s_cmd_axis_tdata;
  logic                   s_cmd_axis_tlast;
  logic                   m_cpl_axis_tvalid;
  logic                   m_cpl_axis_tready;
  logic [   CplAxisW-1:0] m_cpl_axis_tdata;
  logic                   m_cpl_axis_tlast;
  logic                   s_csr_axil_awvalid;
  logic                   s_csr_axil_awready;
  logic [   CsrAddrW-1:0] s_csr_axil_awaddr;
  logic [            2:0] s_csr_axil_awprot;
  logic                   s_csr_axil_wvalid;
  logic                   s_csr_axil_wready;
  logic [   CsrDataW-1:0] s_csr_axil_wdata;
  logic [            3:0] s_csr_axil_wstrb;
  logic                   s_csr_axil_bvalid;
  logic                   s_csr_axil_bready;
  logic [            1:0] s_csr_axil_bresp;
  logic                   s_csr_axil_arvalid;
  logic                   s_csr_axil_arready;
  logic [   CsrAddrW-1:0] s_csr_axil_araddr;
  logic [            2:0] s_csr_axil_arprot;
  logic                   s_csr_axil_rvalid;
  logic                   s_csr_axil_rready;
  logic [   CsrDataW-1:0] s_csr_axil_rdata;
  logic [            1:0] s_csr_axil_rresp;
  logic                   irq;

  uaru_top u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_key_axis_tvalid   (s_key_axis_tvalid),
      .s_key_axis_tready   (s_key_axis_tready),
      .s_key_axis_tdata    (s_key_axis_tdata),
      .s_key_axis_tlast    (s_key_axis_tlast),
      .m_result_axis_tvalid(m_result_axis_tvalid),
      .m_result_axis_tready(m_result_axis_tready),
      .m_result_axis_tdata (m_result_axis_tdata),
      .m_result_axis_tlast (m_result_axis_tlast),
      .s_cmd_axis_tvalid   (s_cmd_axis_tvalid),
      .s_cmd_axis_tready   (s_cmd_axis_tready),
      .s_cmd_axis_tdata    (s_cmd_axis_tdata),
      .s_cmd_axis_tlast    (s_cmd_axis_tlast),
      .m_cpl_axis_tvalid   (m_cpl_axis_tvalid),
      .m_cpl_axis_tready   (m_cpl_axis_tready),
      .m_cpl_axis_tdata    (m_cpl_axis_tdata),
      .m_cpl_axis_tlast    (m_cpl_axis_tlast),
      .s_csr_axil_awvalid  (s_csr_axil_awvalid),
      .s_csr_axil_awready  (s_csr_axil_awready),
      .s_csr_axil_awaddr   (s_csr_axil_awaddr),
      .s_csr_axil_awprot   (s_csr_axil_awprot),
      .s_csr_axil_wvalid   (s_csr_axil_wvalid),
      .s_csr_axil_wready   (s_csr_axil_wready),
      .s_csr_axil_wdata    (s_csr_axil_wdata),
      .s_csr_axil_wstrb    (s_csr_axil_wstrb),
      .s_csr_axil_bvalid   (s_csr_axil_bvalid),
      .s_csr_axil_bready   (s_csr_axil_bready),
      .s_csr_axil_bresp    (s_csr_axil_bresp),
      .s_csr_axil_arvalid  (s_csr_axil_arvalid),
      .s_csr_axil_arready  (s_csr_axil_arready),
      .s_csr_axil_araddr   (s_csr_axil_araddr),
      .s_csr_axil_arprot   (s_csr_axil_arprot),
      .s_csr_axil_rvalid   (s_csr_axil_rvalid),
      .s_csr_axil_rready   (s_csr_axil_rready),
      .s_csr_axil_rdata    (s_csr_axil_rdata),
      .s_csr_axil_rresp    (s_csr_axil_rresp),
      .irq                 (irq)
  );

  // CONTROL OUTPUTS
  logic [NumControl-1:0] control;

  assign control = {
    s_key_axis_tready,
    m_result_axis_tvalid,
    s_cmd_axis_tready,
    m_cpl_axis_tvalid,
    s_csr_axil_awready,
    s_csr_axil_wready,
    s_csr_axil_bvalid,
    s_csr_axil_arready,
    s_csr_axil_rvalid,
    m_result_axis_tlast,
    m_cpl_axis_tlast,
    irq
  };

  // CLOCK
  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  // STIMULUS AND CHECK
  int unsigned unknown_cycles;

  initial begin
    unknown_cycles       = 0;
    rst_n                = 1'b0;
    s_key_axis_tvalid    = 1'b0;
    s_key_axis_tdata     = '0;
    s_key_axis_tlast     = 1'b0;
    m_result_axis_tready = 1'b1;
    s_cmd_axis_tvalid    = 1'b0;
    s_cmd_axis_tdata     = '0;
    s_cmd_axis_tlast     = 1'b0;
    m_cpl_axis_tready    = 1'b1;
    s_csr_axil_awvalid   = 1'b0;
    s_csr_axil_awaddr    = '0;
    s_csr_axil_awprot    = '0;
    s_csr_axil_wvalid    = 1'b0;
    s_csr_axil_wdata     = '0;
    s_csr_axil_wstrb     = '0;
    s_csr_axil_bready    = 1'b1;
    s_csr_axil_arvalid   = 1'b0;
    s_csr_axil_araddr    = '0;
    s_csr_axil_arprot    = '0;
    s_csr_axil_rready    = 1'b1;

    repeat (ResetCycles) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // From the first edge after the release on, every control output must be 0 or 1
    for (int unsigned cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        unknown_cycles++;
        if (unknown_cycles <= 5)
          $display("cycle %0d after reset: control outputs %b", cycle, control);
      end
    end

    if (unknown_cycles != 0) begin
      $display("FAIL: control outputs unknown in %0d of %0d cycles", unknown_cycles, CheckCycles);
      $fatal(1);
    end
    $display("PASS: control outputs known in all %0d cycles after reset", CheckCycles);
    $finish;
  end

endmodule
