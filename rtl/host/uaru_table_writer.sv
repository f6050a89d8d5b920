// Maintenance executor for next-hop, ECMP, raw memory and sync commands.
module uaru_table_writer
  import uaru_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         seq_writer_start,
    input  cmd_t                         seq_writer_cmd,
    output logic                         writer_seq_done,
    output cmd_status_e                  writer_seq_status,
    output logic        [  CplDataW-1:0] writer_seq_data,
    output logic                         writer_cpl_read_valid,  // read data for the completion
    output logic        [MaintDataW-1:0] writer_cpl_read_data,
    output logic                         host_fabric_req_valid,
    output maint_req_t                   host_fabric_req,
    input  logic                         fabric_host_req_ready,
    // Only the requester and valid fields of the broadcasts are needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  maint_perf_t                  fabric_req_perf,
    input  maint_rsp_t                   fabric_req_rsp
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned SyndromeFieldW = 12;
  localparam logic [EcmpSlotCountW-1:0] MaxSlotCount = EcmpSlotCountW'(4096);
  localparam int unsigned DataWidthW = $clog2(MaintDataW + 1);
  localparam int unsigned CheckWidthW = $clog2(MaintCheckW + 1);
  localparam int unsigned RootCheckW = ecc_check_bits(TrieRootW);
  localparam int unsigned NodeCheckW = ecc_check_bits(TrieNodeW);
  localparam int unsigned ResultCheckW = ecc_check_bits(ResultWordW);
  localparam int unsigned NextHopCheckW = ecc_check_bits(NextHopW);
  localparam int unsigned GroupCheckW = ecc_check_bits(EcmpGroupW);
  localparam int unsigned MemberCheckW = ecc_check_bits(EcmpMemberW);

  typedef enum logic [2:0] {
    WRITER_IDLE,
    WRITER_DECODE,
    WRITER_POST,
    WRITER_PERFORM,
    WRITER_RESPONSE,
    WRITER_DONE
  } writer_state_e;

  writer_state_e                      state_q;
  // Each opcode reads its own fields of the command.
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_t                               cmd_q;
  cmd_table_write_t                   table_cmd;
  cmd_mem_t                           mem_cmd;
  ecmp_group_t                        group_word;
  /* verilator lint_on UNUSEDSIGNAL */
  maint_req_t                         req_next;
  logic                               decode_bad;
  maint_req_t                         req_q;
  logic                               bad_q;
  logic                               perf_hit;
  logic                               rsp_hit;
  logic                               read_expected;
  logic                               read_capture;
  logic             [ MaintDataW-1:0] data_mask_q;
  logic             [MaintCheckW-1:0] check_mask_q;
  logic             [ MaintDataW-1:0] data_mask_next;
  logic             [MaintCheckW-1:0] check_mask_next;
  logic             [   CplDataW-1:0] read_word_q;

  assign table_cmd = cmd_table_write_t'(cmd_q.payload);
  assign mem_cmd = cmd_mem_t'(cmd_q.payload);
  assign group_word = ecmp_group_t'(table_cmd.word);

  // COMMAND LATCH
  always_ff @(posedge clk) begin
    if (seq_writer_start) cmd_q <= seq_writer_cmd;
  end

  // REQUEST DECODE
  always_comb begin
    req_next = '0;
    req_next.requester = REQ_HOST;
    req_next.write = 1'b1;
    req_next.commit = 1'b1;
    req_next.addr = MaintAddrW'(table_cmd.index);
    decode_bad = 1'b0;
    unique case (cmd_q.opcode)
      OP_NH_WRITE: begin
        req_next.mem = MEM_NEXT_HOP;
        req_next.wdata = MaintDataW'(table_cmd.word);
        decode_bad = 32'(table_cmd.index) >= NextHopDepth;
      end
      OP_ECMP_GROUP: begin
        req_next.mem = MEM_ECMP_GROUP;
        req_next.wdata = MaintDataW'(table_cmd.word);
        decode_bad = (32'(table_cmd.index) >= EcmpGroupDepth) ||
            (group_word.slot_count > MaxSlotCount) ||
            !ecmp_slots_in_range(group_word.slot_base, group_word.slot_count);
      end
      OP_ECMP_MEMBER: begin
        req_next.mem = MEM_ECMP_MEMBER;
        req_next.wdata = MaintDataW'(table_cmd.word[EcmpMemberW-1:0]);
        decode_bad = (32'(table_cmd.index) >= EcmpMemberDepth) ||
            !next_hop_in_range(table_cmd.word[EcmpMemberW-1:0]);
      end
      OP_MEM_READ, OP_MEM_WRITE: begin
        req_next.mem = mem_cmd.mem;
        req_next.addr = mem_cmd.addr;
        req_next.write = (cmd_q.opcode == OP_MEM_WRITE);
        req_next.commit = (cmd_q.opcode == OP_MEM_WRITE);
        req_next.raw = (cmd_q.opcode == OP_MEM_READ) || !mem_cmd.encode;
        if (cmd_q.opcode == OP_MEM_WRITE) begin
          req_next.wcheck = mem_cmd.check;
          req_next.wdata  = mem_cmd.data;
        end
        decode_bad = !mem_is_built(mem_cmd.mem) || (32'(mem_cmd.addr) >= mem_depth(mem_cmd.mem));
      end
      OP_SYNC: begin
        req_next.mem   = MEM_BARRIER;
        req_next.addr  = '0;
        req_next.write = 1'b0;
      end
      default: decode_bad = 1'b1;
    endcase
  end

  // Bits above the memory's own data and check width read as zero.
  // The case gives widths, not masks, so synthesis sees a small table and a
  // thermometer compare instead of a ROM of full-width masks.
  logic [ DataWidthW-1:0] data_width_next;
  logic [CheckWidthW-1:0] check_width_next;

  always_comb begin
    data_width_next  = '0;
    check_width_next = '0;
    unique case (mem_cmd.mem)
      MEM_TRIE_L1: begin
        data_width_next  = DataWidthW'(TrieRootW);
        check_width_next = CheckWidthW'(RootCheckW);
      end
      MEM_TRIE_L2, MEM_TRIE_L3, MEM_TRIE_L4, MEM_TRIE_L5, MEM_TRIE_L6, MEM_TRIE_L7, MEM_TRIE_L8,
      MEM_TRIE_L9, MEM_TRIE_L10, MEM_TRIE_L11: begin
        data_width_next  = DataWidthW'(TrieNodeW);
        check_width_next = CheckWidthW'(NodeCheckW);
      end
      MEM_ROUTE_RESULT: begin
        data_width_next  = DataWidthW'(ResultWordW);
        check_width_next = CheckWidthW'(ResultCheckW);
      end
      MEM_NEXT_HOP: begin
        data_width_next  = DataWidthW'(NextHopW);
        check_width_next = CheckWidthW'(NextHopCheckW);
      end
      MEM_ECMP_GROUP: begin
        data_width_next  = DataWidthW'(EcmpGroupW);
        check_width_next = CheckWidthW'(GroupCheckW);
      end
      MEM_ECMP_MEMBER: begin
        data_width_next  = DataWidthW'(EcmpMemberW);
        check_width_next = CheckWidthW'(MemberCheckW);
      end
      MEM_HOST_SLOT0, MEM_HOST_SLOT1, MEM_HOST_SLOT2, MEM_HOST_SLOT3, MEM_HOST_SLOT4,
      MEM_HOST_SLOT5, MEM_HOST_SLOT6, MEM_HOST_SLOT7: begin
        data_width_next  = DataWidthW'(HostSlotW);
        check_width_next = CheckWidthW'(ecc_check_bits(HostSlotW));
      end
      MEM_LP_GOLDEN, MEM_LP_ARRAY: begin
        data_width_next  = DataWidthW'(LongPrefixW);
        check_width_next = CheckWidthW'(ecc_check_bits(LongPrefixW));
      end
      MEM_ACL_ROOT: begin
        data_width_next  = DataWidthW'(AclRootW);
        check_width_next = CheckWidthW'(ecc_check_bits(AclRootW));
      end
      MEM_ACL_L2, MEM_ACL_L3, MEM_ACL_L4, MEM_ACL_L5, MEM_ACL_L6, MEM_ACL_L7, MEM_ACL_L8,
      MEM_ACL_L9: begin
        data_width_next  = DataWidthW'(AclNodeW);
        check_width_next = CheckWidthW'(ecc_check_bits(AclNodeW));
      end
      MEM_ACL_LANE0, MEM_ACL_LANE1, MEM_ACL_LANE2, MEM_ACL_LANE3, MEM_ACL_LANE4, MEM_ACL_LANE5,
      MEM_ACL_LANE6, MEM_ACL_LANE7: begin
        data_width_next  = DataWidthW'(MaintDataW);
        check_width_next = CheckWidthW'(ecc_check_bits(AclLaneWordW));
      end
      MEM_RULE_COUNTER, MEM_NH_COUNTER: begin
        data_width_next  = DataWidthW'(CounterWordW);
        check_width_next = CheckWidthW'(ecc_check_bits(CounterWordW));
      end
      default: begin
        data_width_next  = '0;
        check_width_next = '0;
      end
    endcase
  end

  for (genvar i = 0; i < MaintDataW; i++) begin : gen_data_mask
    assign data_mask_next[i] = (DataWidthW'(i) < data_width_next);
  end

  for (genvar i = 0; i < MaintCheckW; i++) begin : gen_check_mask
    assign check_mask_next[i] = (CheckWidthW'(i) < check_width_next);
  end

  // SEQUENCE
  assign perf_hit = fabric_req_perf.valid && (fabric_req_perf.requester == REQ_HOST);
  assign rsp_hit = fabric_req_rsp.valid && (fabric_req_rsp.requester == REQ_HOST);
  assign read_expected = !req_q.write && (req_q.mem != MEM_BARRIER);

  // The response may arrive together with the performed-access report, so
  // it is taken in either state.
  assign read_capture = rsp_hit && read_expected &&
      ((state_q == WRITER_RESPONSE) || (state_q == WRITER_PERFORM && perf_hit));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WRITER_IDLE;
    end else begin
      unique case (state_q)
        WRITER_IDLE: if (seq_writer_start) state_q <= WRITER_DECODE;
        WRITER_DECODE: state_q <= decode_bad ? WRITER_DONE : WRITER_POST;
        WRITER_POST: if (fabric_host_req_ready) state_q <= WRITER_PERFORM;
        WRITER_PERFORM: begin
          if (perf_hit && (!read_expected || rsp_hit)) state_q <= WRITER_DONE;
          else if (perf_hit) state_q <= WRITER_RESPONSE;
        end
        WRITER_RESPONSE: if (rsp_hit) state_q <= WRITER_DONE;
        WRITER_DONE: state_q <= WRITER_IDLE;
        default: state_q <= WRITER_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
      bad_q <= 1'b0;
      data_mask_q <= '0;
      check_mask_q <= '0;
    end else if (state_q == WRITER_DECODE) begin
      req_q <= req_next;
      bad_q <= decode_bad;
      data_mask_q <= data_mask_next;
      check_mask_q <= check_mask_next;
    end
  end

  // READ CAPTURE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_word_q <= '0;
    end else if (state_q == WRITER_DECODE) begin
      read_word_q <= '0;
    end else if (read_capture) begin
      read_word_q <= {
        2'b00,
        fabric_req_rsp.err_uncorr,
        fabric_req_rsp.err_corr,
        fabric_req_rsp.syndrome[SyndromeFieldW-1:0],
        fabric_req_rsp.rcheck & check_mask_q
      };
    end
  end

  always_ff @(posedge clk) begin
    if (read_capture) begin
      writer_cpl_read_data <= fabric_req_rsp.rdata & data_mask_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) writer_cpl_read_valid <= 1'b0;
    else if (writer_cpl_read_valid || read_capture) writer_cpl_read_valid <= read_capture;
  end

  // OUTPUTS
  assign host_fabric_req_valid = (state_q == WRITER_POST);
  assign host_fabric_req = req_q;
  assign writer_seq_done = (state_q == WRITER_DONE);
  assign writer_seq_status = bad_q ? ST_BAD_COMMAND : ST_OK;
  assign writer_seq_data = read_word_q;

endmodule
