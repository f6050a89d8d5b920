// MEM_INJECT executor: flips one or two bits of a stored codeword.
module uaru_mem_inject
  import uaru_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // sequencer
    input  logic                       host_inject_start,
    // Only the payload of the command is needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  cmd_t                       host_inject_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       inject_host_done,
    output cmd_status_e                inject_host_status,
    output logic        [CplDataW-1:0] inject_host_data,         // always zero
    // maintenance bus
    output logic                       inject_fabric_req_valid,
    output maint_req_t                 inject_fabric_req,
    input  logic                       fabric_inject_req_ready,
    // Only the requester, valid and read result fields are needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  maint_perf_t                fabric_req_perf,
    input  maint_rsp_t                 fabric_req_rsp
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NumMemId = 2 ** MemIdW;
  localparam int unsigned BitIndexW = 10;

  // ---------------------------------------------------------------------------
  // MEMORY TABLES
  // ---------------------------------------------------------------------------
  logic [ NumMemId-1:0] built_of;
  logic [ NumMemId-1:0] counter_of;
  logic [ MaintAddrW:0] depth_of     [NumMemId];
  logic [BitIndexW-1:0] data_width_of[NumMemId];
  logic [BitIndexW-1:0] code_width_of[NumMemId];

  for (genvar id = 0; id < NumMemId; id++) begin : gen_mem_table
    localparam int unsigned Depth = mem_depth(mem_id_e'(id));
    localparam int unsigned DataW = mem_data_w(mem_id_e'(id));
    localparam int unsigned CheckW = (DataW == 0) ? 0 : ecc_check_bits(DataW);

    assign built_of[id] = Depth != 0;
    assign counter_of[id] = mem_is_counter(mem_id_e'(id));
    assign depth_of[id] = (MaintAddrW + 1)'(Depth);
    assign data_width_of[id] = BitIndexW'(DataW);
    assign code_width_of[id] = BitIndexW'(DataW + CheckW);
  end

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    INJECT_IDLE,
    INJECT_DECODE,
    INJECT_READ_POST,
    INJECT_READ_WAIT,
    INJECT_WRITE_POST,
    INJECT_WRITE_WAIT,
    INJECT_DONE
  } inject_state_e;

  inject_state_e                   state_q;
  // Reserved payload bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_inject_t                     cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            bad_q;
  logic                            counter_q;
  logic          [ MaintDataW-1:0] flip_data_q;
  logic          [MaintCheckW-1:0] flip_check_q;
  logic                            perf_seen_q;
  logic                            rsp_seen_q;
  logic          [ MaintDataW-1:0] read_data_q;
  logic          [MaintCheckW-1:0] read_check_q;

  logic                            perf_hit;
  logic                            rsp_hit;
  logic                            read_finished;

  assign perf_hit = fabric_req_perf.valid && (fabric_req_perf.requester == REQ_INJECT);
  assign rsp_hit = fabric_req_rsp.valid && (fabric_req_rsp.requester == REQ_INJECT);
  assign read_finished = (state_q == INJECT_READ_WAIT) && (perf_seen_q || perf_hit) &&
      (rsp_seen_q || rsp_hit);

  always_ff @(posedge clk) begin
    if (host_inject_start) cmd_q <= cmd_inject_t'(host_inject_cmd.payload);
  end

  // ---------------------------------------------------------------------------
  // DECODE
  // ---------------------------------------------------------------------------
  logic [  BitIndexW-1:0] data_width;
  logic [  BitIndexW-1:0] code_width;
  logic                   decode_bad;
  logic [ MaintDataW-1:0] flip_data_next;
  logic [MaintCheckW-1:0] flip_check_next;

  assign data_width = data_width_of[cmd_q.mem];
  assign code_width = code_width_of[cmd_q.mem];

  // Flipping one bit twice would leave the word as it was
  assign decode_bad = !built_of[cmd_q.mem] || ({1'b0, cmd_q.addr} >= depth_of[cmd_q.mem]) ||
      (cmd_q.bit_a >= code_width) ||
      (cmd_q.two_bits && ((cmd_q.bit_b >= code_width) || (cmd_q.bit_b == cmd_q.bit_a)));

  // Bit i below the data width is data bit i, from it on check bit i - width
  // A check bit index is below 16 whenever the command is good
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BitIndexW-1:0] check_index_a;
  logic [BitIndexW-1:0] check_index_b;
  /* verilator lint_on UNUSEDSIGNAL */

  assign check_index_a = cmd_q.bit_a - data_width;
  assign check_index_b = cmd_q.bit_b - data_width;

  always_comb begin
    flip_data_next  = '0;
    flip_check_next = '0;
    if (cmd_q.bit_a < data_width) flip_data_next[cmd_q.bit_a[8:0]] = 1'b1;
    else flip_check_next[check_index_a[3:0]] = 1'b1;
    if (cmd_q.two_bits) begin
      if (cmd_q.bit_b < data_width) flip_data_next[cmd_q.bit_b[8:0]] = 1'b1;
      else flip_check_next[check_index_b[3:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_q <= 1'b0;
      counter_q <= 1'b0;
      flip_data_q <= '0;
      flip_check_q <= '0;
    end else if (state_q == INJECT_DECODE) begin
      bad_q <= decode_bad;
      counter_q <= counter_of[cmd_q.mem];
      flip_data_q <= flip_data_next;
      flip_check_q <= flip_check_next;
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  // A table word takes a raw read and a raw write of the flipped codeword. No
  // other access can be posted between them, because the arbiter grants only
  // the inject from its read to its write. A counter word takes one flip
  // access that the statistics pipeline applies, so no increment is lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= INJECT_IDLE;
    end else begin
      unique case (state_q)
        INJECT_IDLE: if (host_inject_start) state_q <= INJECT_DECODE;
        INJECT_DECODE: begin
          if (decode_bad) state_q <= INJECT_DONE;
          else if (counter_of[cmd_q.mem]) state_q <= INJECT_WRITE_POST;
          else state_q <= INJECT_READ_POST;
        end
        INJECT_READ_POST: if (fabric_inject_req_ready) state_q <= INJECT_READ_WAIT;
        INJECT_READ_WAIT: if (read_finished) state_q <= INJECT_WRITE_POST;
        INJECT_WRITE_POST: if (fabric_inject_req_ready) state_q <= INJECT_WRITE_WAIT;
        INJECT_WRITE_WAIT: if (perf_hit) state_q <= INJECT_DONE;
        INJECT_DONE: state_q <= INJECT_IDLE;
        default: state_q <= INJECT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_seen_q <= 1'b0;
      rsp_seen_q  <= 1'b0;
    end else if ((state_q == INJECT_DECODE) || perf_hit || rsp_hit) begin
      perf_seen_q <= (state_q != INJECT_DECODE) && (perf_seen_q || perf_hit);
      rsp_seen_q  <= (state_q != INJECT_DECODE) && (rsp_seen_q || rsp_hit);
    end
  end

  // READ CAPTURE
  always_ff @(posedge clk) begin
    if (rsp_hit && (state_q == INJECT_READ_WAIT)) begin
      read_data_q  <= fabric_req_rsp.rdata;
      read_check_q <= fabric_req_rsp.rcheck;
    end
  end

  // ---------------------------------------------------------------------------
  // REQUEST
  // ---------------------------------------------------------------------------
  always_comb begin
    inject_fabric_req = '0;
    inject_fabric_req.requester = REQ_INJECT;
    inject_fabric_req.mem = cmd_q.mem;
    inject_fabric_req.addr = cmd_q.addr;
    inject_fabric_req.raw = 1'b1;
    if (state_q == INJECT_WRITE_POST) begin
      inject_fabric_req.write  = 1'b1;
      inject_fabric_req.commit = 1'b1;
      inject_fabric_req.flip   = counter_q;
      inject_fabric_req.wdata  = counter_q ? flip_data_q : (read_data_q ^ flip_data_q);
      inject_fabric_req.wcheck = counter_q ? flip_check_q : (read_check_q ^ flip_check_q);
    end
  end

  assign inject_fabric_req_valid = (state_q == INJECT_READ_POST) || (state_q == INJECT_WRITE_POST);

  // ---------------------------------------------------------------------------
  // COMPLETION
  // ---------------------------------------------------------------------------
  assign inject_host_done = (state_q == INJECT_DONE);
  assign inject_host_status = bad_q ? ST_BAD_COMMAND : ST_OK;
  assign inject_host_data = '0;

endmodule
