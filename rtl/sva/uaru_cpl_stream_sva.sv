// Completion queue occupancy and reservation checks.
module uaru_cpl_stream_sva
  import uaru_pkg::*;
#(
    parameter int unsigned QueueDepth = 4,
    parameter int unsigned CountW = 3
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic        [CountW-1:0] used_q,
    input logic        [CountW-1:0] reserved_q,
    input logic                     seq_cpl_reserve,
    input logic                     seq_cpl_reserve_read,
    input logic                     seq_cpl_push,
    /* verilator lint_off UNUSEDSIGNAL */
    input cpl_header_t              seq_cpl_header,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     read_reserved_q,
    input logic                     pop,
    input logic                     cpl_seq_slot_free,
    input logic                     cpl_seq_read_free,
    input logic                     m_cpl_axis_tvalid,
    input logic                     m_cpl_axis_tlast
);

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

  // A read completion with data beats always owns the read buffer
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_cpl_push && seq_cpl_header.beats != BeatCountW'(1) |->
      read_reserved_q && (seq_cpl_header.opcode == OP_MEM_READ ||
                          seq_cpl_header.opcode == OP_COUNTER_READ));
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind uaru_cpl_stream uaru_cpl_stream_sva #(
    .QueueDepth(QueueDepth),
    .CountW    (CountW)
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
    .m_cpl_axis_tlast    (m_cpl_axis_tlast)
);
