// Key order, outstanding count and fixed latency from the key port to the result port.
/* verilator lint_off SYNCASYNCNET */
module uaru_result_path_sva
  import uaru_pkg::*;
#(
    localparam int unsigned CreditW    = $clog2(Latency + 2),
    localparam int unsigned OrderDepth = 64,
    localparam int unsigned OrderW     = $clog2(OrderDepth + 1)
) (
    // Only the tag fields of the key and result beats are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_key_axis_tvalid,
    input logic                   s_key_axis_tready,
    input logic [   KeyAxisW-1:0] s_key_axis_tdata,
    input logic                   m_result_axis_tvalid,
    input logic                   m_result_axis_tready,
    input logic [ResultAxisW-1:0] m_result_axis_tdata,
    input logic [    CreditW-1:0] credit_count_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic               accept;
  logic               stall;
  logic               pop;
  // Only the tags of the beats are compared
  /* verilator lint_off UNUSEDSIGNAL */
  key_t               key_beat;
  result_t            result_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [TagW-1:0] key_tag;
  logic    [TagW-1:0] result_tag;

  assign accept = s_key_axis_tvalid && s_key_axis_tready;
  assign stall = m_result_axis_tvalid && !m_result_axis_tready;
  assign pop = m_result_axis_tvalid && m_result_axis_tready;
  assign key_beat = key_t'(s_key_axis_tdata);
  assign result_beat = result_t'(m_result_axis_tdata);
  assign key_tag = key_beat.tag;
  assign result_tag = result_beat.tag;

  // ---------------------------------------------------------------------------
  // OUTSTANDING KEYS
  // ---------------------------------------------------------------------------
  logic [TagW-1:0] order_tag_q[OrderDepth];
  logic [OrderW-1:0] order_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_count_q <= '0;
    end else if (accept || pop) begin
      order_count_q <= order_count_q + OrderW'(accept) - OrderW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < OrderDepth; e++) begin
      if (pop) order_tag_q[e] <= (e + 1 < OrderDepth) ? order_tag_q[e+1] : '0;
      if (accept && (32'(order_count_q) - 32'(pop) == 32'(e))) order_tag_q[e] <= key_tag;
    end
  end

  a_outstanding :
  assert property (32'(order_count_q) <= Latency + 1);

  a_credit_count :
  assert property (32'(credit_count_q) == 32'(order_count_q));

  // Results leave in key order, once each
  a_order :
  assert property (pop |-> (order_count_q != '0) && (result_tag == order_tag_q[0]));

  // ---------------------------------------------------------------------------
  // LATENCY
  // ---------------------------------------------------------------------------
  // A key with no stall from its acceptance on is at the head exactly L
  // cycles later.
  logic [Latency:1]           flight_key_q;
  logic [Latency:1]           flight_clean_q;
  logic [Latency:1][TagW-1:0] flight_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_key_q   <= '0;
      flight_clean_q <= '0;
    end else begin
      flight_key_q   <= {flight_key_q[Latency-1:1], accept};
      flight_clean_q <= {flight_clean_q[Latency-1:1] & {(Latency - 1) {!stall}}, !stall};
    end
  end

  always_ff @(posedge clk) begin
    flight_tag_q <= {flight_tag_q[Latency-1:1], key_tag};
  end

  a_latency :
  assert property (flight_key_q[Latency] && flight_clean_q[Latency] |->
                   m_result_axis_tvalid && (result_tag == flight_tag_q[Latency]));

endmodule

bind uaru_top uaru_result_path_sva u_uaru_result_path_sva (
    .clk                 (clk),
    .rst_n               (rst_sync_n),
    .s_key_axis_tvalid   (s_key_axis_tvalid),
    .s_key_axis_tready   (s_key_axis_tready),
    .s_key_axis_tdata    (s_key_axis_tdata),
    .m_result_axis_tvalid(m_result_axis_tvalid),
    .m_result_axis_tready(m_result_axis_tready),
    .m_result_axis_tdata (m_result_axis_tdata),
    .credit_count_q      (u_key_intake.credit_count_q)
);
