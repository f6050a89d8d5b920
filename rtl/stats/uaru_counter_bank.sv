// Counter memory with a read-modify-write pipeline that forwards the newest value of an index.
module uaru_counter_bank
  import uaru_pkg::*;
#(
    parameter uaru_pkg::mem_id_e MemId = uaru_pkg::MEM_NH_COUNTER,
    parameter int unsigned Depth = 1024,
    parameter int unsigned HalfW = 32,  // one half of a packet or byte counter
    localparam int unsigned IndexW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk,
    input logic rst_n,
    input slot_t stats_bank_slot_s50,
    input logic stats_bank_increment_s50,  // only with a key slot
    input logic [IndexW-1:0] stats_bank_index_s50,
    input logic [HalfW-1:0] stats_bank_bytes_s50,
    input maint_head_t fabric_ram_head,
    input init_bus_t fabric_ram_init,
    output maint_done_t bank_fabric_done,  // registered, the cycle after the access
    output maint_rsp_t bank_fabric_rsp,  // five cycles after the access
    output ecc_event_t bank_fabric_ecc
);

  localparam int unsigned WordW = 4 * HalfW;  // bytes on top of packets
  localparam int unsigned PairW = 2 * HalfW;  // one half of both counters
  localparam int unsigned CheckW = ecc_check_bits(WordW);
  localparam int unsigned HammingW = CheckW - 1;
  localparam int unsigned CodeLength = WordW + HammingW;
  localparam int unsigned Window = 5;  // accesses in flight that the array does not show yet
  localparam logic [CheckW-1:0] PoisonCheck = CheckW'(3);  // c0 and c1 flipped in a zero word

  if (WordW > MaintDataW || CheckW > MaintCheckW || IndexW > MaintAddrW) begin : gen_bad_size
    $error("uaru_counter_bank word or index wider than the maintenance bus");
  end

  typedef enum logic [2:0] {
    ACCESS_INCREMENT,
    ACCESS_READ,
    ACCESS_READ_CLEAR,
    ACCESS_SCRUB,
    ACCESS_WRITE,
    ACCESS_RAW_WRITE,
    ACCESS_FLIP,
    ACCESS_RAW_READ
  } access_e;

  typedef struct packed {
    access_e access;
    logic                  writes;     // the result goes back to the array
    logic                  responds;   // a maintenance read
    logic                  in_range;
    logic [IndexW-1:0]     index;
    logic [MaintAddrW-1:0] addr;
    requester_e            requester;
    logic [HalfW-1:0]      bytes;
  } op_t;

  // WORD HALVES
  // The low half of a word is {bytes[HalfW-1:0], packets[HalfW-1:0]}
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PairW-1:0] low_half(input logic [WordW-1:0] word);
    return {word[3*HalfW-1:2*HalfW], word[HalfW-1:0]};
  endfunction

  function automatic logic [PairW-1:0] high_half(input logic [WordW-1:0] word);
    return {word[4*HalfW-1:3*HalfW], word[2*HalfW-1:HalfW]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [WordW-1:0] join_halves(input logic [PairW-1:0] low,
                                                   input logic [PairW-1:0] high);
    return {high[PairW-1:HalfW], low[PairW-1:HalfW], high[HalfW-1:0], low[HalfW-1:0]};
  endfunction

  // SYNDROME HELPERS
  // A stored codeword is the encoded value XOR an error pattern. A pattern
  // with zero data bits is recovered from the syndrome alone.
  function automatic logic [CheckW-1:0] check_pattern(input logic [CheckW-1:0] syndrome);
    return {syndrome[HammingW] ^ (^syndrome[HammingW-1:0]), syndrome[HammingW-1:0]};
  endfunction

  function automatic logic syndrome_corrected(input logic [CheckW-1:0] syndrome);
    return syndrome[HammingW] && (32'(syndrome[HammingW-1:0]) <= CodeLength);
  endfunction

  function automatic logic syndrome_uncorrectable(input logic [CheckW-1:0] syndrome);
    return (syndrome[HammingW] && (32'(syndrome[HammingW-1:0]) > CodeLength)) ||
        (!syndrome[HammingW] && (syndrome[HammingW-1:0] != '0));
  endfunction

  // ---------------------------------------------------------------------------
  // STAGE 50: ACCESS
  // ---------------------------------------------------------------------------
  // The commit flag and the bus bits above the counter word are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  maint_req_t              head_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    head_mine_s50;
  logic                    head_in_range_s50;
  logic                    bubble_s50;
  logic                    maint_hit_s50;
  logic                    valid_s50;
  op_t                     op_s50;
  logic                    rd_en_s50;
  logic       [IndexW-1:0] rd_addr_s50;

  assign head_req = fabric_ram_head.req;
  assign head_mine_s50 = fabric_ram_head.valid && (head_req.mem == MemId) &&
      !fabric_ram_init.active;
  assign head_in_range_s50 = (head_req.addr < MaintAddrW'(Depth));
  assign bubble_s50 = slot_is_bubble(stats_bank_slot_s50);

  // The head stays up in the cycle after the registered done, so that cycle
  // is masked to avoid performing it twice.
  assign maint_hit_s50 = head_mine_s50 && bubble_s50 && seq_ge(
      stats_bank_slot_s50.seq, fabric_ram_head.min_seq
  ) && !bank_fabric_done.valid;

  assign valid_s50 = maint_hit_s50 || (stats_bank_increment_s50 && !fabric_ram_init.active);

  always_comb begin
    op_s50 = '0;
    op_s50.access = ACCESS_INCREMENT;
    op_s50.in_range = 1'b1;
    op_s50.index = stats_bank_index_s50;
    op_s50.bytes = stats_bank_bytes_s50;
    op_s50.requester = head_req.requester;
    op_s50.addr = head_req.addr;
    if (maint_hit_s50) begin
      op_s50.index = IndexW'(head_req.addr);
      op_s50.in_range = head_in_range_s50;
      if (head_req.flip) op_s50.access = ACCESS_FLIP;
      else if (head_req.write && head_req.raw) op_s50.access = ACCESS_RAW_WRITE;
      else if (head_req.write) op_s50.access = ACCESS_WRITE;
      else if (head_req.raw) op_s50.access = ACCESS_RAW_READ;
      else if (head_req.clear) op_s50.access = ACCESS_READ_CLEAR;
      else if (head_req.requester == REQ_SCRUB) op_s50.access = ACCESS_SCRUB;
      else op_s50.access = ACCESS_READ;
    end
    op_s50.responds = maint_hit_s50 && (op_s50.access inside {ACCESS_READ, ACCESS_READ_CLEAR,
                                                              ACCESS_SCRUB, ACCESS_RAW_READ});
    op_s50.writes = valid_s50 && op_s50.in_range && !(op_s50.access inside {ACCESS_READ,
                                                                             ACCESS_RAW_READ});
  end

  // Every bubble for this memory reads the head's word, so the array controls
  // do not wait for the perform decision.
  assign rd_en_s50 = (stats_bank_increment_s50 ||
                      (bubble_s50 && head_mine_s50 && head_in_range_s50)) &&
      !fabric_ram_init.active;
  assign rd_addr_s50 = stats_bank_slot_s50.key ? stats_bank_index_s50 : IndexW'(head_req.addr);

  // DONE REGISTER
  maint_done_t done_s50;

  always_comb begin
    done_s50 = '0;
    if (maint_hit_s50) begin
      done_s50.valid   = 1'b1;
      done_s50.seq     = stats_bank_slot_s50.seq;
      done_s50.key_num = stats_bank_slot_s50.key_num;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_fabric_done <= '0;
    end else if (maint_hit_s50 || bank_fabric_done.valid) begin
      bank_fabric_done <= done_s50;
    end
  end

  // ---------------------------------------------------------------------------
  // OPERATION PIPELINE
  // ---------------------------------------------------------------------------
  logic [     54:51] valid_q;
  op_t               op_s51;
  op_t               op_s52;
  op_t               op_s53;
  /* verilator lint_off UNUSEDSIGNAL */
  op_t               op_s54;  // increment fields are spent
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ WordW-1:0] request_data_s51;
  logic [CheckW-1:0] request_check_s51;
  logic [ WordW-1:0] request_data_s52;
  logic [CheckW-1:0] request_check_s52;
  logic [ WordW-1:0] request_data_s53;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      if (valid_s50 || valid_q[51]) valid_q[51] <= valid_s50;
      for (int stage = 52; stage <= 54; stage++) begin
        if (valid_q[stage-1] || valid_q[stage]) valid_q[stage] <= valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s50) op_s51 <= op_s50;
    if (valid_q[51]) op_s52 <= op_s51;
    if (valid_q[52]) op_s53 <= op_s52;
    if (valid_q[53]) op_s54 <= op_s53;
  end

  // Request words are loaded only for a performed access
  always_ff @(posedge clk) begin
    if (maint_hit_s50) begin
      request_data_s51  <= head_req.wdata[WordW-1:0];
      request_check_s51 <= head_req.wcheck[CheckW-1:0];
    end
    if (valid_q[51]) begin
      request_data_s52  <= request_data_s51;
      request_check_s52 <= request_check_s51;
    end
    if (valid_q[52]) request_data_s53 <= request_data_s52;
  end

  // Writers and their index, kept until no younger access can forward from them
  logic [53+Window:51] writer_q;
  logic [51+Window:51][IndexW-1:0] writer_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_q <= '0;
    end else begin
      if (op_s50.writes || writer_q[51]) writer_q[51] <= op_s50.writes;
      for (int stage = 52; stage <= 53 + Window; stage++) begin
        if (writer_q[stage-1] || writer_q[stage]) writer_q[stage] <= writer_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_s50.writes) writer_index_q[51] <= op_s50.index;
    for (int stage = 52; stage <= 51 + Window; stage++) begin
      if (writer_q[stage-1]) writer_index_q[stage] <= writer_index_q[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 51: ARRAY WORD AND FORWARD SELECT
  // ---------------------------------------------------------------------------
  logic [       WordW-1:0] array_data_s51;
  logic [      CheckW-1:0] array_check_s51;
  logic [      CheckW-1:0] array_syndrome_s51;
  logic [       WordW-1:0] mem_value_s51;
  logic [      CheckW-1:0] mem_syndrome_s51;
  logic [      CheckW-1:0] request_syndrome_s51;
  logic [        Window:1] forward_s51;
  logic [       WordW-1:0] array_wr_data;
  logic [CheckW+WordW-1:0] array_wr_error;
  logic                    array_wr_en;
  logic [      IndexW-1:0] array_wr_addr;

  // Corrected data and flags of the wrapper are rebuilt below from the syndrome
  /* verilator lint_off UNUSEDSIGNAL */
  logic [       WordW-1:0] unused_corrected_s51;
  logic                    unused_corr_flag_s51;
  logic                    unused_uncorr_flag_s51;
  logic [       WordW-1:0] unused_request_corrected_s51;
  logic                    unused_request_corr_s51;
  logic                    unused_request_uncorr_s51;
  /* verilator lint_on UNUSEDSIGNAL */

  uaru_ecc_ram_2p #(
      .Depth(Depth),
      .DataW(WordW)
  ) u_ram (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_en            (rd_en_s50),
      .rd_addr          (rd_addr_s50),
      .rd_data          (array_data_s51),
      .rd_check         (array_check_s51),
      .rd_syndrome      (array_syndrome_s51),
      .rd_data_corrected(unused_corrected_s51),
      .rd_corrected     (unused_corr_flag_s51),
      .rd_uncorrectable (unused_uncorr_flag_s51),
      .wr_en            (array_wr_en),
      .wr_addr          (array_wr_addr),
      .wr_data          (array_wr_data),
      .wr_error         (array_wr_error),
      .fabric_ram_init  (fabric_ram_init)
  );

  // The check bits are fully described by the syndrome
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CheckW-1:0] unused_array_check_s51;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_array_check_s51 = array_check_s51;

  // An out-of-range maintenance access sees an all-zero word
  assign mem_value_s51 = op_s51.in_range ? array_data_s51 : '0;
  assign mem_syndrome_s51 = op_s51.in_range ? array_syndrome_s51 : '0;

  // Syndrome of the request word, for a raw write and for a flip pattern
  uaru_secded_dec #(
      .DataW(WordW)
  ) u_request_dec (
      .data          (request_data_s51),
      .check         (request_check_s51),
      .data_corrected(unused_request_corrected_s51),
      .syndrome      (request_syndrome_s51),
      .corrected     (unused_request_corr_s51),
      .uncorrectable (unused_request_uncorr_s51)
  );

  // Newest older writer of the same index, by distance
  always_comb begin
    forward_s51 = '0;
    for (int distance = Window; distance >= 1; distance--) begin
      if (writer_q[51+distance] && writer_index_q[51+distance] == op_s51.index) begin
        forward_s51 = '0;
        forward_s51[distance] = op_s51.in_range;
      end
    end
  end

  logic [ WordW-1:0] mem_value_s52;
  logic [CheckW-1:0] mem_syndrome_s52;
  logic [CheckW-1:0] request_syndrome_s52;
  logic [  Window:1] forward_s52;

  always_ff @(posedge clk) begin
    if (valid_q[51]) begin
      mem_value_s52        <= mem_value_s51;
      mem_syndrome_s52     <= mem_syndrome_s51;
      request_syndrome_s52 <= request_syndrome_s51;
      forward_s52          <= forward_s51;
    end
  end

  // ---------------------------------------------------------------------------
  // RESULT STATE
  // ---------------------------------------------------------------------------
  // Every writer carries its result as a value, a data error pattern, a check
  // error pattern and their syndrome. The low half and the patterns are known
  // one stage before the high half.
  logic [52+Window:53][ PairW-1:0] result_low_q;
  logic [52+Window:53][ WordW-1:0] result_edata_q;
  logic [52+Window:53][CheckW-1:0] result_echeck_q;
  logic [52+Window:53][CheckW-1:0] result_synd_q;
  logic [53+Window:54][ PairW-1:0] result_high_q;

  // ---------------------------------------------------------------------------
  // STAGE 52: BASE SELECT AND LOW ADD
  // ---------------------------------------------------------------------------
  logic [   PairW-1:0]             base_low_s52;
  logic [   WordW-1:0]             base_edata_s52;
  logic [  CheckW-1:0]             base_echeck_s52;
  logic [  CheckW-1:0]             base_synd_s52;
  logic                            base_corr_s52;
  logic                            base_uncorr_s52;
  logic [   WordW-1:0]             base_flip_s52;
  logic [   PairW-1:0]             decoded_low_s52;
  logic [     HalfW:0]             packets_sum_s52;
  logic [     HalfW:0]             bytes_sum_s52;
  logic [   PairW-1:0]             next_low_s52;
  logic [   WordW-1:0]             next_edata_s52;
  logic [  CheckW-1:0]             next_echeck_s52;
  logic [  CheckW-1:0]             next_synd_s52;

  always_comb begin
    base_low_s52    = low_half(mem_value_s52);
    base_edata_s52  = '0;
    base_echeck_s52 = check_pattern(mem_syndrome_s52);
    base_synd_s52   = mem_syndrome_s52;
    for (int distance = 1; distance <= Window; distance++) begin
      if (forward_s52[distance]) begin
        base_low_s52    = result_low_q[52+distance];
        base_edata_s52  = result_edata_q[52+distance];
        base_echeck_s52 = result_echeck_q[52+distance];
        base_synd_s52   = result_synd_q[52+distance];
      end
    end
  end

  assign base_corr_s52   = syndrome_corrected(base_synd_s52);
  assign base_uncorr_s52 = syndrome_uncorrectable(base_synd_s52);

  // Data bits that the decoder would flip for this syndrome
  for (genvar i = 0; i < WordW; i++) begin : gen_flip
    localparam logic [HammingW-1:0] Position = HammingW'(uaru_secded_pkg::data_position(i));
    assign base_flip_s52[i] = base_synd_s52[HammingW] && (base_synd_s52[HammingW-1:0] == Position);
  end

  assign decoded_low_s52 = base_low_s52 ^ low_half(base_edata_s52) ^ low_half(base_flip_s52);
  assign packets_sum_s52 = {1'b0, decoded_low_s52[HalfW-1:0]} + (HalfW + 1)'(1);
  assign bytes_sum_s52   = {1'b0, decoded_low_s52[PairW-1:HalfW]} + {1'b0, op_s52.bytes};

  always_comb begin
    next_low_s52    = base_low_s52;
    next_edata_s52  = base_edata_s52;
    next_echeck_s52 = base_echeck_s52;
    next_synd_s52   = base_synd_s52;
    unique case (op_s52.access)
      ACCESS_INCREMENT, ACCESS_SCRUB: begin
        next_edata_s52 = '0;
        if (base_uncorr_s52) begin
          next_low_s52    = '0;
          next_echeck_s52 = PoisonCheck;
          next_synd_s52   = PoisonCheck;
        end else begin
          next_echeck_s52 = '0;
          next_synd_s52   = '0;
          if (op_s52.access == ACCESS_INCREMENT) begin
            next_low_s52 = {bytes_sum_s52[HalfW-1:0], packets_sum_s52[HalfW-1:0]};
          end else begin
            next_low_s52 = decoded_low_s52;
          end
        end
      end
      ACCESS_READ_CLEAR: begin
        next_low_s52    = '0;
        next_edata_s52  = '0;
        next_echeck_s52 = '0;
        next_synd_s52   = '0;
      end
      ACCESS_WRITE: begin
        next_low_s52    = low_half(request_data_s52);
        next_edata_s52  = '0;
        next_echeck_s52 = '0;
        next_synd_s52   = '0;
      end
      ACCESS_RAW_WRITE: begin
        next_low_s52    = low_half(request_data_s52);
        next_edata_s52  = '0;
        next_echeck_s52 = check_pattern(request_syndrome_s52);
        next_synd_s52   = request_syndrome_s52;
      end
      ACCESS_FLIP: begin
        next_edata_s52  = base_edata_s52 ^ request_data_s52;
        next_echeck_s52 = base_echeck_s52 ^ request_check_s52;
        next_synd_s52   = base_synd_s52 ^ request_syndrome_s52;
      end
      default: ;
    endcase
  end

  // Carried to stage 53
  logic              packets_carry_s53;
  logic              bytes_carry_s53;
  logic [ PairW-1:0] base_low_s53;
  logic [ PairW-1:0] decoded_low_s53;
  logic [ PairW-1:0] mem_high_s53;
  logic [ WordW-1:0] base_edata_s53;
  logic [CheckW-1:0] base_echeck_s53;
  logic [CheckW-1:0] base_synd_s53;
  logic [ PairW-1:0] base_flip_high_s53;
  logic              base_corr_s53;
  logic              base_uncorr_s53;
  logic [  Window:1] forward_s53;

  always_ff @(posedge clk) begin
    if (valid_q[52]) begin
      packets_carry_s53  <= packets_sum_s52[HalfW];
      bytes_carry_s53    <= bytes_sum_s52[HalfW];
      base_low_s53       <= base_low_s52;
      decoded_low_s53    <= decoded_low_s52;
      mem_high_s53       <= high_half(mem_value_s52);
      base_edata_s53     <= base_edata_s52;
      base_echeck_s53    <= base_echeck_s52;
      base_synd_s53      <= base_synd_s52;
      base_flip_high_s53 <= high_half(base_flip_s52);
      base_corr_s53      <= base_corr_s52;
      base_uncorr_s53    <= base_uncorr_s52;
      forward_s53        <= forward_s52;
    end
  end

  // RESULT SHIFT
  always_ff @(posedge clk) begin
    if (valid_q[52] && op_s52.writes) begin
      result_low_q[53]    <= next_low_s52;
      result_edata_q[53]  <= next_edata_s52;
      result_echeck_q[53] <= next_echeck_s52;
      result_synd_q[53]   <= next_synd_s52;
    end
    for (int stage = 54; stage <= 52 + Window; stage++) begin
      if (writer_q[stage-1]) begin
        result_low_q[stage]    <= result_low_q[stage-1];
        result_edata_q[stage]  <= result_edata_q[stage-1];
        result_echeck_q[stage] <= result_echeck_q[stage-1];
        result_synd_q[stage]   <= result_synd_q[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 53: HIGH ADD
  // ---------------------------------------------------------------------------
  logic [PairW-1:0] base_high_s53;
  logic [PairW-1:0] decoded_high_s53;
  logic [PairW-1:0] next_high_s53;
  logic [HalfW-1:0] packets_high_s53;
  logic [HalfW-1:0] bytes_high_s53;

  always_comb begin
    base_high_s53 = mem_high_s53;
    for (int distance = 1; distance <= Window; distance++) begin
      if (forward_s53[distance]) base_high_s53 = result_high_q[53+distance];
    end
  end

  assign decoded_high_s53 = base_high_s53 ^ high_half(base_edata_s53) ^ base_flip_high_s53;
  assign packets_high_s53 = decoded_high_s53[HalfW-1:0] + HalfW'(packets_carry_s53);
  assign bytes_high_s53   = decoded_high_s53[PairW-1:HalfW] + HalfW'(bytes_carry_s53);

  always_comb begin
    next_high_s53 = base_high_s53;
    unique case (op_s53.access)
      ACCESS_INCREMENT: next_high_s53 = base_uncorr_s53 ? '0 : {bytes_high_s53, packets_high_s53};
      ACCESS_SCRUB: next_high_s53 = base_uncorr_s53 ? '0 : decoded_high_s53;
      ACCESS_READ_CLEAR: next_high_s53 = '0;
      ACCESS_WRITE, ACCESS_RAW_WRITE: next_high_s53 = high_half(request_data_s53);
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (valid_q[53] && op_s53.writes) result_high_q[54] <= next_high_s53;
    for (int stage = 55; stage <= 53 + Window; stage++) begin
      if (writer_q[stage-1]) result_high_q[stage] <= result_high_q[stage-1];
    end
  end

  // Base word for the read response
  logic [ WordW-1:0] base_value_s54;
  logic [ WordW-1:0] decoded_value_s54;
  logic [ WordW-1:0] base_edata_s54;
  logic [CheckW-1:0] base_echeck_s54;
  logic [CheckW-1:0] base_synd_s54;
  logic              base_corr_s54;
  logic              base_uncorr_s54;

  always_ff @(posedge clk) begin
    if (valid_q[53] && op_s53.responds) begin
      base_value_s54    <= join_halves(base_low_s53, base_high_s53);
      decoded_value_s54 <= join_halves(decoded_low_s53, decoded_high_s53);
      base_edata_s54    <= base_edata_s53;
      base_echeck_s54   <= base_echeck_s53;
      base_synd_s54     <= base_synd_s53;
      base_corr_s54     <= base_corr_s53;
      base_uncorr_s54   <= base_uncorr_s53;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 54: WRITE AND RESPONSE
  // ---------------------------------------------------------------------------
  assign array_wr_en    = valid_q[54] && op_s54.writes;
  assign array_wr_addr  = op_s54.index;
  assign array_wr_data  = join_halves(result_low_q[54], result_high_q[54]);
  assign array_wr_error = {result_echeck_q[54], result_edata_q[54]};

  logic       [CheckW-1:0] base_check_s54;
  maint_rsp_t              rsp_s54;

  uaru_secded_enc #(
      .DataW(WordW)
  ) u_response_enc (
      .data (base_value_s54),
      .check(base_check_s54)
  );

  always_comb begin
    rsp_s54 = '0;
    if (valid_q[54] && op_s54.responds) begin
      rsp_s54.valid      = 1'b1;
      rsp_s54.requester  = op_s54.requester;
      rsp_s54.mem        = MemId;
      rsp_s54.addr       = op_s54.addr;
      rsp_s54.err_corr   = base_corr_s54;
      rsp_s54.err_uncorr = base_uncorr_s54;
      rsp_s54.syndrome   = MaintCheckW'(base_synd_s54);
      rsp_s54.rcheck     = MaintCheckW'(base_check_s54 ^ base_echeck_s54);
      if (op_s54.access == ACCESS_RAW_READ) begin
        rsp_s54.rdata = MaintDataW'(base_value_s54 ^ base_edata_s54);
      end else begin
        rsp_s54.rdata = MaintDataW'(decoded_value_s54);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_fabric_rsp <= '0;
    end else if (rsp_s54.valid || bank_fabric_rsp.valid) begin
      bank_fabric_rsp <= rsp_s54;
    end
  end

  // ---------------------------------------------------------------------------
  // ERROR EVENTS
  // ---------------------------------------------------------------------------
  // Increments and maintenance reads report the word they decoded. Writes
  // and flips do not read.
  ecc_event_t ecc_s52;

  always_comb begin
    ecc_s52 = '0;
    if (valid_q[52] && (base_corr_s52 || base_uncorr_s52) &&
        (op_s52.access == ACCESS_INCREMENT || op_s52.responds)) begin
      ecc_s52.valid = 1'b1;
      ecc_s52.uncorr = base_uncorr_s52;
      ecc_s52.mem = MemId;
      ecc_s52.addr = (op_s52.access == ACCESS_INCREMENT) ? MaintAddrW'(op_s52.index) : op_s52.addr;
      ecc_s52.syndrome = MaintCheckW'(base_synd_s52);
      if (op_s52.access == ACCESS_INCREMENT) ecc_s52.source = ECC_SRC_LOOKUP;
      else if (op_s52.requester == REQ_SCRUB) ecc_s52.source = ECC_SRC_SCRUB;
      else ecc_s52.source = ECC_SRC_MAINT;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_fabric_ecc <= '0;
    end else if (ecc_s52.valid || bank_fabric_ecc.valid) begin
      bank_fabric_ecc <= ecc_s52;
    end
  end

endmodule
