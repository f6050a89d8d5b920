// Completion queue, output register and retirement flag checks.
module uaru_cpl_stream_sva
  import uaru_pkg::*;
#(
    parameter int unsigned QueueDepth = 4,
    parameter int unsigned CountW = 3,
    parameter int unsigned PtrW = 2
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic        [    CountW-1:0] used_q,
    input logic        [    CountW-1:0] reserved_q,
    input logic                         seq_cpl_reserve,
    input logic                         seq_cpl_reserve_read,
    input logic                         seq_cpl_push,
    /* verilator lint_off UNUSEDSIGNAL */
    input cpl_header_t                  seq_cpl_header,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         read_reserved_q,
    input logic                         pop,
    input logic                         cpl_seq_slot_free,
    input logic                         cpl_seq_read_free,
    input logic                         m_cpl_axis_tvalid,
    input logic                         m_cpl_axis_tready,
    input logic        [  CplAxisW-1:0] m_cpl_axis_tdata,
    input logic                         m_cpl_axis_tlast,
    input logic                         head_valid,
    input logic                         head_last,
    input logic        [  CplAxisW-1:0] head_data,
    input logic                         beat_fire,
    input logic                         port_fire,
    input logic                         port_end,
    input logic                         cpl_csr_sent,
    input logic                         out_bad_q,
    input logic                         cpl_csr_bad_sent,
    input logic        [QueueDepth-1:0] retired_q,
    input logic        [      PtrW-1:0] write_ptr_q
);

  logic [QueueDepth-1:0] written_q;
  logic                  cpl_bad_end;

  // Completion status from the port
  uaru_cpl_status_sva u_cpl_status (
      .clk              (clk),
      .rst_n            (rst_n),
      .m_cpl_axis_tvalid(m_cpl_axis_tvalid),
      .m_cpl_axis_tready(m_cpl_axis_tready),
      .m_cpl_axis_tdata (m_cpl_axis_tdata),
      .m_cpl_axis_tlast (m_cpl_axis_tlast),
      .cpl_bad_end      (cpl_bad_end)
  );

  // Entries written since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (seq_cpl_push && write_ptr_q == PtrW'(entry)) written_q[entry] <= 1'b1;
      end
    end
  end

  // Lint sees the reset as both synchronous and asynchronous once it
  // is sampled by a disable condition.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n) used_q <= CountW'(QueueDepth));
  assert property (@(posedge clk) disable iff (!rst_n) reserved_q <= CountW'(QueueDepth));
  assert property (@(posedge clk) disable iff (!rst_n) used_q <= reserved_q);
  assert property (@(posedge clk) disable iff (!rst_n) seq_cpl_reserve |-> cpl_seq_slot_free);
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_cpl_reserve_read |-> cpl_seq_read_free && seq_cpl_reserve);
  assert property (@(posedge clk) disable iff (!rst_n) seq_cpl_push |-> used_q < reserved_q);
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> used_q != '0);

  // The header array is not reset, so tlast must stay low while tvalid is low
  assert property (@(posedge clk) disable iff (!rst_n) m_cpl_axis_tlast |-> m_cpl_axis_tvalid);

  // OUTPUT REGISTER
  // A beat enters only an empty register or one whose beat leaves, so no beat
  // is lost, and each beat enters once and leaves once.
  assert property (@(posedge clk) disable iff (!rst_n) beat_fire |-> head_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_fire |-> !m_cpl_axis_tvalid || m_cpl_axis_tready);
  assert property (@(posedge clk) disable iff (!rst_n) port_fire == (m_cpl_axis_tvalid &&
                                                                     m_cpl_axis_tready));
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_fire |=> m_cpl_axis_tvalid && m_cpl_axis_tdata == $past(
      head_data
  ) && m_cpl_axis_tlast == $past(
      head_last
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    !beat_fire && port_fire |=> !m_cpl_axis_tvalid);
  assert property (@(posedge clk) disable iff (!rst_n) !beat_fire && !port_fire |=> $stable(
      m_cpl_axis_tvalid
  ) && $stable(
      m_cpl_axis_tdata
  ) && $stable(
      m_cpl_axis_tlast
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    m_cpl_axis_tvalid && !m_cpl_axis_tready |=> m_cpl_axis_tvalid);
  assert property (@(posedge clk) disable iff (!rst_n) port_end |=> cpl_csr_sent);
  assert property (@(posedge clk) disable iff (!rst_n) !port_end |=> !cpl_csr_sent);

  // BAD-COMMAND PULSE
  assert property (@(posedge clk) disable iff (!rst_n) cpl_csr_bad_sent == cpl_bad_end);

  // The bad flag rides only on a valid last beat
  assert property (@(posedge clk) disable iff (!rst_n) out_bad_q |-> m_cpl_axis_tvalid && m_cpl_axis_tlast);

  // RETIREMENT FLAG
  // A flag cleared means its entry holds a pushed wait sequence.
  for (genvar entry = 0; entry < QueueDepth; entry++) begin : gen_retired
    assert property (@(posedge clk) disable iff (!rst_n) !retired_q[entry] |-> written_q[entry]);
  end

  // A read completion with data beats always owns the read buffer
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_cpl_push && seq_cpl_header.beats != BeatCountW'(1) |->
      read_reserved_q && (seq_cpl_header.opcode == OP_MEM_READ ||
                          seq_cpl_header.opcode == OP_COUNTER_READ));
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind uaru_cpl_stream uaru_cpl_stream_sva #(
    .QueueDepth(QueueDepth),
    .CountW    (CountW),
    .PtrW      (PtrW)
) u_cpl_stream_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .used_q              (used_q),
    .reserved_q          (reserved_q),
    .seq_cpl_reserve     (seq_cpl_reserve),
    .seq_cpl_reserve_read(seq_cpl_reserve_read),
    .seq_cpl_push        (seq_cpl_push),
    .seq_cpl_header      (seq_cpl_header),
    .read_reserved_q     (read_reserved_q),
    .pop                 (pop),
    .cpl_seq_slot_free   (cpl_seq_slot_free),
    .cpl_seq_read_free   (cpl_seq_read_free),
    .m_cpl_axis_tvalid   (m_cpl_axis_tvalid),
    .m_cpl_axis_tready   (m_cpl_axis_tready),
    .m_cpl_axis_tdata    (m_cpl_axis_tdata),
    .m_cpl_axis_tlast    (m_cpl_axis_tlast),
    .head_valid          (head_valid),
    .head_last           (head_last),
    .head_data           (head_data),
    .beat_fire           (beat_fire),
    .port_fire           (port_fire),
    .port_end            (port_end),
    .cpl_csr_sent        (cpl_csr_sent),
    .out_bad_q           (out_bad_q),
    .cpl_csr_bad_sent    (cpl_csr_bad_sent),
    .retired_q           (retired_q),
    .write_ptr_q         (write_ptr_q)
);
