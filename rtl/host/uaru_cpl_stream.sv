// Completion queue in command order, released by bubble retirement.
module uaru_cpl_stream
  import uaru_pkg::*;
#(
    parameter int unsigned QueueDepth = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // reservation and push
    output logic                         cpl_seq_slot_free,
    output logic                         cpl_seq_read_free,
    input  logic                         seq_cpl_reserve,
    input  logic                         seq_cpl_reserve_read,
    input  logic                         seq_cpl_push,
    input  cpl_header_t                  seq_cpl_header,
    input  logic                         seq_cpl_wait,
    input  logic        [BubbleSeqW-1:0] seq_cpl_wait_seq,
    input  logic                         writer_cpl_read_valid,
    input  logic        [MaintDataW-1:0] writer_cpl_read_data,
    input  logic        [BubbleSeqW-1:0] fabric_req_retired_seq,
    // completion port
    output logic                         m_cpl_axis_tvalid,
    input  logic                         m_cpl_axis_tready,
    output logic        [  CplAxisW-1:0] m_cpl_axis_tdata,
    output logic                         m_cpl_axis_tlast,
    // status
    output logic                         cpl_csr_sent,
    output logic                         cpl_csr_bad_sent,
    output logic                         cpl_csr_stalled
);

  localparam int unsigned PtrW = (QueueDepth > 1) ? $clog2(QueueDepth) : 1;
  localparam int unsigned CountW = $clog2(QueueDepth + 1);
  localparam int unsigned ReadBeats = MaintDataW / CplAxisW;

  cpl_header_t                  header_q        [QueueDepth];
  logic        [BubbleSeqW-1:0] wait_seq_q      [QueueDepth];
  logic        [QueueDepth-1:0] retired_q;
  logic        [      PtrW-1:0] write_ptr_q;
  logic        [      PtrW-1:0] read_ptr_q;
  logic        [    CountW-1:0] used_q;
  logic        [    CountW-1:0] reserved_q;
  logic                         read_reserved_q;
  logic        [MaintDataW-1:0] read_data_q;
  logic        [BeatCountW-1:0] beat_q;
  cpl_header_t                  head;
  logic                         head_valid;
  logic                         head_last;
  logic        [  CplAxisW-1:0] head_data;
  logic                         beat_fire;
  logic                         pop;
  logic                         out_valid_q;
  logic                         out_last_q;
  logic                         out_bad_q;
  logic        [  CplAxisW-1:0] out_data_q;
  logic                         port_fire;
  logic                         port_end;

  // RESERVATION
  assign cpl_seq_slot_free = (reserved_q < CountW'(QueueDepth));
  assign cpl_seq_read_free = !read_reserved_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reserved_q <= '0;
    else if (seq_cpl_reserve != pop)
      reserved_q <= seq_cpl_reserve ? reserved_q + 1'b1 : reserved_q - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_reserved_q <= 1'b0;
    else if (seq_cpl_reserve_read) read_reserved_q <= 1'b1;
    else if (pop && (head.opcode == OP_MEM_READ || head.opcode == OP_COUNTER_READ))
      read_reserved_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (writer_cpl_read_valid) read_data_q <= writer_cpl_read_data;
  end

  // QUEUE
  always_ff @(posedge clk) begin
    if (seq_cpl_push) begin
      header_q[write_ptr_q]   <= seq_cpl_header;
      wait_seq_q[write_ptr_q] <= seq_cpl_wait_seq;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      used_q      <= '0;
    end else if (seq_cpl_push || pop) begin
      if (seq_cpl_push)
        write_ptr_q <= (write_ptr_q == PtrW'(QueueDepth - 1)) ? '0 : write_ptr_q + 1'b1;
      if (pop) read_ptr_q <= (read_ptr_q == PtrW'(QueueDepth - 1)) ? '0 : read_ptr_q + 1'b1;
      if (seq_cpl_push != pop) used_q <= seq_cpl_push ? used_q + 1'b1 : used_q - 1'b1;
    end
  end

  // RETIREMENT
  // The flag is sticky so that a completion held by a stalled port is not
  // lost when the 16-bit retired sequence number wraps past it. It resets to
  // 1 and stays 1 in every free entry, so the unreset wait sequence of an
  // entry is compared only after a push has written it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_q <= '1;
    end else begin
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (seq_cpl_push && write_ptr_q == PtrW'(entry)) begin
          retired_q[entry] <= !seq_cpl_wait || seq_ge(fabric_req_retired_seq, seq_cpl_wait_seq);
        end else if (!retired_q[entry]) begin
          retired_q[entry] <= seq_ge(fabric_req_retired_seq, wait_seq_q[entry]);
        end
      end
    end
  end

  // HEAD BEATS
  assign head = header_q[read_ptr_q];
  assign head_valid = (used_q != '0) && retired_q[read_ptr_q];
  assign head_last = (beat_q == head.beats - 1'b1) || (head.beats == '0);
  assign beat_fire = head_valid && (!out_valid_q || m_cpl_axis_tready);
  assign pop = beat_fire && head_last;

  always_comb begin
    head_data = head;
    for (int beat = 1; beat <= ReadBeats; beat++) begin
      if (beat_q == BeatCountW'(beat)) head_data = read_data_q[(beat-1)*CplAxisW+:CplAxisW];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_q <= '0;
    else if (beat_fire) beat_q <= head_last ? '0 : beat_q + 1'b1;
  end

  // OUTPUT REGISTER
  // Every port signal comes from a flop. A beat moves in when the register is
  // empty or its beat leaves in the same cycle.
  assign port_fire = out_valid_q && m_cpl_axis_tready;
  assign port_end  = port_fire && out_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_bad_q   <= 1'b0;
    end else if (beat_fire) begin
      out_valid_q <= 1'b1;
      out_last_q  <= head_last;
      out_bad_q   <= head_last && head.status == ST_BAD_COMMAND;
    end else if (port_fire) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_bad_q   <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire) out_data_q <= head_data;
  end

  assign m_cpl_axis_tvalid = out_valid_q;
  assign m_cpl_axis_tlast  = out_last_q;
  assign m_cpl_axis_tdata  = out_data_q;

  // STATUS PULSES
  // The bad-command pulse is the handover itself, so that IRQ_STATUS bit 3 is
  // set by the edge that moves the beat. The output register holds the bad
  // flag only with a valid last beat, so the port's ready is the one gate.
  assign cpl_csr_bad_sent  = out_bad_q && m_cpl_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_csr_sent    <= 1'b0;
      cpl_csr_stalled <= 1'b0;
    end else begin
      if (cpl_csr_sent || port_end) cpl_csr_sent <= port_end;
      if (cpl_csr_stalled != (m_cpl_axis_tvalid && !m_cpl_axis_tready)) begin
        cpl_csr_stalled <= m_cpl_axis_tvalid && !m_cpl_axis_tready;
      end
    end
  end

endmodule
