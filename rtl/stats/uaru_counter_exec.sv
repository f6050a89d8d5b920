// COUNTER_READ executor: one counter read, with or without clear, in a maintenance bubble.
module uaru_counter_exec
  import uaru_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         host_stats_start,
    // The payload carries the whole command
    /* verilator lint_off UNUSEDSIGNAL */
    input  cmd_t                         host_exe_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         stats_host_done,
    output cmd_status_e                  stats_host_status,
    output logic        [  CplDataW-1:0] stats_host_data,
    output logic        [BeatCountW-1:0] stats_host_beats,
    output logic                         stats_cpl_read_valid,
    output logic        [MaintDataW-1:0] stats_cpl_read_data,
    output logic                         stats_fabric_req_valid,
    output maint_req_t                   stats_fabric_req,
    input  logic                         fabric_stats_req_ready,
    // Only the requester and valid fields of the broadcasts are needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  maint_perf_t                  fabric_req_perf,
    input  maint_rsp_t                   fabric_req_rsp
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned ReadBeats = 2;  // header and the counter word

  typedef enum logic [2:0] {
    EXEC_IDLE,
    EXEC_DECODE,
    EXEC_POST,
    EXEC_WAIT,
    EXEC_DONE
  } exec_state_e;

  exec_state_e  state_q;
  // Only the counter fields of the payload are read
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_counter_t counter_cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         decode_bad;
  logic         bad_q;
  logic         perf_hit;
  logic         rsp_hit;
  logic         perf_seen_q;
  logic         rsp_seen_q;
  logic         uncorr_q;
  maint_req_t   req_q;

  // COMMAND LATCH
  always_ff @(posedge clk) begin
    if (host_stats_start) counter_cmd_q <= cmd_counter_t'(host_exe_cmd.payload);
  end

  assign decode_bad = !mem_is_counter(
      counter_cmd_q.mem
  ) || (32'(counter_cmd_q.index) >= mem_depth(
      counter_cmd_q.mem
  ));

  // SEQUENCE
  assign perf_hit = fabric_req_perf.valid && (fabric_req_perf.requester == REQ_STATS);
  assign rsp_hit = fabric_req_rsp.valid && (fabric_req_rsp.requester == REQ_STATS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= EXEC_IDLE;
    end else begin
      unique case (state_q)
        EXEC_IDLE: if (host_stats_start) state_q <= EXEC_DECODE;
        EXEC_DECODE: state_q <= decode_bad ? EXEC_DONE : EXEC_POST;
        EXEC_POST: if (fabric_stats_req_ready) state_q <= EXEC_WAIT;
        EXEC_WAIT: begin
          if ((perf_hit || perf_seen_q) && (rsp_hit || rsp_seen_q)) state_q <= EXEC_DONE;
        end
        EXEC_DONE: state_q <= EXEC_IDLE;
        default: state_q <= EXEC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_q <= 1'b0;
      req_q <= '0;
    end else if (state_q == EXEC_DECODE) begin
      bad_q <= decode_bad;
      req_q <= '0;
      req_q.requester <= REQ_STATS;
      req_q.mem <= counter_cmd_q.mem;
      req_q.addr <= counter_cmd_q.index;
      req_q.clear <= counter_cmd_q.clear;
      req_q.commit <= counter_cmd_q.clear;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_seen_q <= 1'b0;
      rsp_seen_q  <= 1'b0;
    end else if (state_q == EXEC_DECODE || state_q == EXEC_WAIT) begin
      perf_seen_q <= (state_q == EXEC_WAIT) && (perf_seen_q || perf_hit);
      rsp_seen_q  <= (state_q == EXEC_WAIT) && (rsp_seen_q || rsp_hit);
    end
  end

  // READ CAPTURE
  logic read_capture;

  assign read_capture = (state_q == EXEC_WAIT) && rsp_hit && !rsp_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uncorr_q <= 1'b0;
    end else if (state_q == EXEC_DECODE || read_capture) begin
      uncorr_q <= read_capture && fabric_req_rsp.err_uncorr;
    end
  end

  always_ff @(posedge clk) begin
    if (read_capture) stats_cpl_read_data <= MaintDataW'(fabric_req_rsp.rdata[CounterWordW-1:0]);
  end

  // The data is handed over with the completion
  assign stats_cpl_read_valid = (state_q == EXEC_DONE) && !bad_q && !uncorr_q;

  // OUTPUTS
  assign stats_fabric_req_valid = (state_q == EXEC_POST);
  assign stats_fabric_req = req_q;
  assign stats_host_done = (state_q == EXEC_DONE);
  assign stats_host_data = '0;

  always_comb begin
    stats_host_status = ST_OK;
    stats_host_beats  = BeatCountW'(ReadBeats);
    if (bad_q) begin
      stats_host_status = ST_BAD_COMMAND;
      stats_host_beats  = BeatCountW'(1);
    end else if (uncorr_q) begin
      stats_host_status = ST_ECC_ERROR;
      stats_host_beats  = BeatCountW'(1);
    end
  end

endmodule
