// Command beat assembly, length check and resynchronization on tlast.
module uaru_cmd_parser
  import uaru_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                fabric_init_done,
    input  logic                s_cmd_axis_tvalid,
    output logic                s_cmd_axis_tready,
    input  logic [CmdAxisW-1:0] s_cmd_axis_tdata,
    input  logic                s_cmd_axis_tlast,
    output logic                parser_seq_valid,
    input  logic                seq_parser_ready,
    output cmd_t                parser_seq_cmd,
    output logic                parser_seq_bad,          // length or opcode check failed
    output logic                parser_csr_cmd_received
);

  localparam int unsigned HeaderPayloadW = CmdAxisW - 32;
  localparam int unsigned BeatIndexMax = (1 << BeatCountW) - 1;

  logic                         init_done_q;
  logic                         beat_fire;
  logic                         out_fire;
  logic        [BeatCountW-1:0] beat_index_q;
  logic        [BeatCountW-1:0] beat_count;
  logic        [BeatCountW-1:0] last_count_q;
  logic        [BeatCountW-1:0] expected;
  // The reserved header bits are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_header_t                  header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         out_valid_q;
  cmd_t                         cmd_q;

  // INPUT HANDSHAKE
  // The port stays closed through reset and table init, and while a whole
  // command waits for the sequencer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_done_q <= 1'b0;
    else if (fabric_init_done != init_done_q) init_done_q <= fabric_init_done;
  end

  assign s_cmd_axis_tready = init_done_q && !out_valid_q;
  assign beat_fire = s_cmd_axis_tvalid && s_cmd_axis_tready;
  assign out_fire = parser_seq_valid && seq_parser_ready;
  assign header = cmd_header_t'(s_cmd_axis_tdata);

  // BEAT POSITION
  // The index saturates so that a runaway command can never count back to a
  // legal length.
  assign beat_count = (beat_index_q == BeatCountW'(BeatIndexMax)) ? beat_index_q :
      beat_index_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_index_q <= '0;
    else if (beat_fire) beat_index_q <= s_cmd_axis_tlast ? '0 : beat_count;
  end

  // PAYLOAD CAPTURE
  // The beat slot loads in every cycle the port is ready, valid or not, so
  // tvalid reaches only the few control flops. A slot keeps its last load
  // once the index moves on, and the port closes after the last beat.
  always_ff @(posedge clk) begin
    if (s_cmd_axis_tready) begin
      if (beat_index_q == '0) begin
        cmd_q.opcode <= header.opcode;
        cmd_q.tag <= header.tag;
        cmd_q.beats <= header.beats;
        cmd_q.payload[HeaderPayloadW-1:0] <= header.payload;
        cmd_q.payload[CmdPayloadW-1:HeaderPayloadW] <= '0;
      end
      for (int beat = 1; beat < MaxCmdBeats; beat++) begin
        if (beat_index_q == BeatCountW'(beat)) begin
          cmd_q.payload[HeaderPayloadW+(beat-1)*CmdAxisW+:CmdAxisW] <= s_cmd_axis_tdata;
        end
      end
    end
  end

  // WHOLE COMMAND
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      last_count_q <= '0;
    end else if (beat_fire && s_cmd_axis_tlast) begin
      out_valid_q  <= 1'b1;
      last_count_q <= beat_count;
    end else if (out_fire) begin
      out_valid_q <= 1'b0;
    end
  end

  // LENGTH CHECK
  // The check reads the held header and beat count, not the port, so the
  // opcode decode stays off the input path.
  assign expected = cmd_beats(cmd_q.opcode);

  assign parser_seq_valid = out_valid_q;
  assign parser_seq_cmd = cmd_q;
  assign parser_seq_bad = (expected == '0) || (cmd_q.beats != expected) ||
      (last_count_q != expected);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) parser_csr_cmd_received <= 1'b0;
    else if (parser_csr_cmd_received || beat_fire)
      parser_csr_cmd_received <= beat_fire && s_cmd_axis_tlast;
  end

endmodule
