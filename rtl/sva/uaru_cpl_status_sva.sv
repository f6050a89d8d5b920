// Last beats of BAD_COMMAND completions as seen on a completion port.
module uaru_cpl_status_sva
  import uaru_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                m_cpl_axis_tvalid,
    input  logic                m_cpl_axis_tready,
    input  logic [CplAxisW-1:0] m_cpl_axis_tdata,
    input  logic                m_cpl_axis_tlast,
    output logic                cpl_bad_end
);

  logic        port_fire;
  logic        cpl_end;
  logic        first_q;
  cmd_status_e status_q;
  cmd_status_e status;
  /* verilator lint_off UNUSEDSIGNAL */
  cpl_header_t header;
  /* verilator lint_on UNUSEDSIGNAL */

  // The status sits in beat 0, so it is kept for the later beats of a read
  assign header = cpl_header_t'(m_cpl_axis_tdata);
  assign port_fire = m_cpl_axis_tvalid && m_cpl_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) first_q <= 1'b1;
    else if (port_fire) first_q <= m_cpl_axis_tlast;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) status_q <= ST_OK;
    else if (port_fire && first_q) status_q <= header.status;
  end

  assign status = first_q ? header.status : status_q;
  assign cpl_end = port_fire && m_cpl_axis_tlast;
  assign cpl_bad_end = cpl_end && status == ST_BAD_COMMAND;

endmodule
