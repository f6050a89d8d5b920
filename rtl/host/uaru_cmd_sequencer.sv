// In-order command execution and commit point capture.
module uaru_cmd_sequencer
  import uaru_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // parser
    input logic parser_seq_valid,
    output logic seq_parser_ready,
    input cmd_t parser_seq_cmd,
    input logic parser_seq_bad,
    // completion slots
    input logic cpl_seq_slot_free,
    input logic cpl_seq_read_free,
    output logic seq_cpl_reserve,
    output logic seq_cpl_reserve_read,
    output logic seq_cpl_push,
    output cpl_header_t seq_cpl_header,
    output logic seq_cpl_wait,  // completion waits for a retire
    output logic [BubbleSeqW-1:0] seq_cpl_wait_seq,
    // table writer
    output logic seq_writer_start,
    output cmd_t seq_writer_cmd,
    input logic writer_seq_done,
    input cmd_status_e writer_seq_status,
    input logic [CplDataW-1:0] writer_seq_data,
    // route engine
    output logic host_route_cmd_valid,
    output cmd_t host_route_cmd,
    input logic route_host_cmd_ready,
    input logic route_host_done_valid,
    input cmd_status_e route_host_done_status,
    // executors outside the host interface (index executor_e)
    output logic [NumExecutor-1:0] host_exe_start,
    output cmd_t host_exe_cmd,
    input logic [NumExecutor-1:0] exe_host_done,
    input cmd_status_e exe_host_status[NumExecutor],
    input logic [CplDataW-1:0] exe_host_data[NumExecutor],
    input logic [BeatCountW-1:0] exe_host_beats[NumExecutor],
    // performed accesses
    /* verilator lint_off UNUSEDSIGNAL */
    input maint_perf_t fabric_req_perf,  // write flag not needed
    /* verilator lint_on UNUSEDSIGNAL */
    output logic host_intake_pending
);

  localparam int unsigned MemReadCplBeats = 5;

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_LOCAL,
    SEQ_ROUTE_ISSUE,
    SEQ_ROUTE_WAIT,
    SEQ_WRITER_WAIT,
    SEQ_EXE_WAIT
  } seq_state_e;

  seq_state_e                   state_q;
  cmd_t                         cmd_q;
  cmd_status_e                  local_status_q;
  requester_e                   requester_q;
  logic                         is_route;
  logic                         is_exe;
  executor_e                    exe_index;
  executor_e                    exe_q;
  requester_e                   exe_requester;
  logic                         is_read;
  logic                         start;
  logic                         finish;
  cmd_status_e                  finish_status;
  logic                         perf_hit;
  logic                         access_seen_q;
  logic        [BubbleSeqW-1:0] access_seq_q;
  logic        [   KeyNumW-1:0] access_key_num_q;
  logic                         commit_seen_q;
  logic        [   KeyNumW-1:0] commit_key_num_q;
  logic                         access_seen;
  logic        [BubbleSeqW-1:0] access_seq;
  logic        [   KeyNumW-1:0] access_key_num;
  logic                         commit_seen;
  logic        [   KeyNumW-1:0] commit_key_num;

  // START
  // A command starts only with its completion slot reserved, and a read also
  // needs the single read-data buffer of the completion stream.
  always_comb begin
    unique case (parser_seq_cmd.opcode)
      OP_ROUTE_ADD, OP_ROUTE_DEL, OP_ROUTE_MOD: is_route = 1'b1;
      default: is_route = 1'b0;
    endcase
  end

  always_comb begin
    is_exe = 1'b1;
    exe_index = EXE_ACL;
    exe_requester = REQ_ACL;
    unique case (parser_seq_cmd.opcode)
      OP_ACL_NODE, OP_ACL_RULE, OP_ACL_ROOT, OP_ACL_SWITCH: begin
        exe_index = EXE_ACL;
        exe_requester = REQ_ACL;
      end
      OP_COUNTER_READ: begin
        exe_index = EXE_STATS;
        exe_requester = REQ_STATS;
      end
      OP_MEM_INJECT: begin
        exe_index = EXE_INJECT;
        exe_requester = REQ_INJECT;
      end
      default: is_exe = 1'b0;
    endcase
  end

  // A counter read returns its value in the read-data beats
  assign is_read = (parser_seq_cmd.opcode == OP_MEM_READ) ||
      (parser_seq_cmd.opcode == OP_COUNTER_READ);
  assign start = parser_seq_valid && (state_q == SEQ_IDLE) && cpl_seq_slot_free &&
      (cpl_seq_read_free || !is_read);
  assign seq_parser_ready = start;
  assign seq_cpl_reserve = start;
  assign seq_cpl_reserve_read = start && is_read;

  always_ff @(posedge clk) begin
    if (start) cmd_q <= parser_seq_cmd;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_status_q <= ST_OK;
      requester_q <= REQ_HOST;
      exe_q <= EXE_ACL;
    end else if (start) begin
      local_status_q <= ST_BAD_COMMAND;
      if (is_route) requester_q <= REQ_ROUTE;
      else if (is_exe) requester_q <= exe_requester;
      else requester_q <= REQ_HOST;
      exe_q <= exe_index;
    end
  end

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
    end else begin
      unique case (state_q)
        SEQ_IDLE: begin
          if (start) begin
            if (parser_seq_bad) state_q <= SEQ_LOCAL;
            else if (is_route) state_q <= SEQ_ROUTE_ISSUE;
            else if (is_exe) state_q <= SEQ_EXE_WAIT;
            else state_q <= SEQ_WRITER_WAIT;
          end
        end
        SEQ_LOCAL: state_q <= SEQ_IDLE;
        SEQ_ROUTE_ISSUE: if (route_host_cmd_ready) state_q <= SEQ_ROUTE_WAIT;
        SEQ_ROUTE_WAIT: if (route_host_done_valid) state_q <= SEQ_IDLE;
        SEQ_WRITER_WAIT: if (writer_seq_done) state_q <= SEQ_IDLE;
        SEQ_EXE_WAIT: if (exe_host_done[exe_q]) state_q <= SEQ_IDLE;
        default: state_q <= SEQ_IDLE;
      endcase
    end
  end

  assign seq_writer_start = start && !parser_seq_bad && !is_route && !is_exe;
  assign seq_writer_cmd   = parser_seq_cmd;

  always_comb begin
    host_exe_start = '0;
    host_exe_start[exe_index] = start && !parser_seq_bad && is_exe;
  end

  assign host_exe_cmd = parser_seq_cmd;
  assign host_route_cmd_valid = (state_q == SEQ_ROUTE_ISSUE);
  assign host_route_cmd = cmd_q;
  assign host_intake_pending = (state_q != SEQ_IDLE);

  // COMMIT POINT
  // The access that finishes a command can be reported in its done cycle, so
  // the completion takes the updated values, not the registers.
  assign perf_hit = fabric_req_perf.valid && (fabric_req_perf.requester == requester_q) &&
      (state_q != SEQ_IDLE) && (state_q != SEQ_LOCAL);

  always_comb begin
    access_seen = access_seen_q;
    access_seq = access_seq_q;
    access_key_num = access_key_num_q;
    commit_seen = commit_seen_q;
    commit_key_num = commit_key_num_q;
    if (perf_hit) begin
      access_seen = 1'b1;
      access_seq = fabric_req_perf.seq;
      access_key_num = fabric_req_perf.key_num;
      if (fabric_req_perf.commit) begin
        commit_seen = 1'b1;
        commit_key_num = fabric_req_perf.key_num;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_seen_q <= 1'b0;
      access_seq_q <= '0;
      access_key_num_q <= '0;
      commit_seen_q <= 1'b0;
      commit_key_num_q <= '0;
    end else if (start) begin
      access_seen_q <= 1'b0;
      access_seq_q <= '0;
      access_key_num_q <= '0;
      commit_seen_q <= 1'b0;
      commit_key_num_q <= '0;
    end else if (perf_hit) begin
      access_seen_q <= access_seen;
      access_seq_q <= access_seq;
      access_key_num_q <= access_key_num;
      commit_seen_q <= commit_seen;
      commit_key_num_q <= commit_key_num;
    end
  end

  // FINISH
  always_comb begin
    finish = 1'b0;
    finish_status = local_status_q;
    unique case (state_q)
      SEQ_LOCAL: finish = 1'b1;
      SEQ_ROUTE_WAIT: begin
        finish = route_host_done_valid;
        finish_status = route_host_done_status;
      end
      SEQ_WRITER_WAIT: begin
        finish = writer_seq_done;
        finish_status = writer_seq_status;
      end
      SEQ_EXE_WAIT: begin
        finish = exe_host_done[exe_q];
        finish_status = exe_host_status[exe_q];
      end
      default:   finish = 1'b0;
    endcase
  end

  always_comb begin
    seq_cpl_header = '0;
    seq_cpl_header.opcode = cmd_q.opcode;
    seq_cpl_header.tag = cmd_q.tag;
    seq_cpl_header.status = finish_status;
    seq_cpl_header.beats = BeatCountW'(1);
    if (state_q == SEQ_WRITER_WAIT) begin
      seq_cpl_header.data = writer_seq_data;
      if (cmd_q.opcode == OP_MEM_READ && writer_seq_status == ST_OK) begin
        seq_cpl_header.beats = BeatCountW'(MemReadCplBeats);
      end
    end
    if (state_q == SEQ_EXE_WAIT) begin
      seq_cpl_header.data  = exe_host_data[exe_q];
      seq_cpl_header.beats = exe_host_beats[exe_q];
    end
    if (commit_seen) seq_cpl_header.commit_point = commit_key_num;
    else if (access_seen) seq_cpl_header.commit_point = access_key_num;
  end

  assign seq_cpl_push = finish;
  assign seq_cpl_wait = access_seen;
  assign seq_cpl_wait_seq = access_seq;

endmodule
