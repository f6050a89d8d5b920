// Long-prefix compare array: SECDED entries in flops, corrected and compared every cycle.
module uaru_long_prefix_array
  import uaru_pkg::*;
#(
    localparam int unsigned Entries = LongPrefixEntries,
    localparam int unsigned CheckW = ecc_check_bits(LongPrefixW),
    localparam int unsigned LengthW = 7  // 65 to 127
) (
    input logic clk,
    input logic rst_n,
    input slot_t slot_s6,
    input logic lookup_array_valid_s6,  // IPv6 key with route lookup
    input logic [VrfW-1:0] lookup_array_vrf_s6,
    input logic [AddrW-1:0] lookup_array_addr_s6,
    input maint_head_t fabric_ram_head,
    input init_bus_t fabric_ram_init,
    output maint_done_t array_fabric_done,
    output maint_rsp_t array_fabric_rsp,
    output ecc_event_t array_fabric_ecc,  // maintenance reads only
    output logic array_entry_write,  // a write performed
    output logic [LongPrefixIdxW-1:0] array_entry_write_index,
    output logic [Entries-1:0] array_lookup_match_s7,
    output logic [LengthW-1:0] array_lookup_length_s7[Entries],
    output route_res_t array_lookup_result_s7[Entries],
    output logic [Entries-1:0] array_lookup_err_s7,  // corrected or uncorrectable
    output logic [Entries-1:0] array_lookup_uncorr_s7,
    output logic [CheckW-1:0] array_lookup_syndrome_s7[Entries]
);

  localparam int unsigned HalfW = AddrW / 2;
  localparam int unsigned HammingW = CheckW - 1;

  // ---------------------------------------------------------------------------
  // ENTRY FLOPS
  // ---------------------------------------------------------------------------
  logic      [LongPrefixW-1:0] entry_data    [Entries];
  logic      [     CheckW-1:0] entry_check   [Entries];

  // Check of every entry, every cycle
  lp_entry_t                   entry_fixed   [Entries];
  logic      [     CheckW-1:0] entry_syndrome[Entries];
  logic      [    Entries-1:0] entry_corr;
  logic      [    Entries-1:0] entry_uncorr;

  for (genvar e = 0; e < Entries; e++) begin : g_check
    logic [LongPrefixW-1:0] corrected;

    uaru_secded_dec #(
        .DataW(LongPrefixW)
    ) u_dec (
        .data          (entry_data[e]),
        .check         (entry_check[e]),
        .data_corrected(corrected),
        .syndrome      (entry_syndrome[e]),
        .corrected     (entry_corr[e]),
        .uncorrectable (entry_uncorr[e])
    );

    assign entry_fixed[e] = lp_entry_t'(corrected);
  end

  // ---------------------------------------------------------------------------
  // PERFORM RULE
  // ---------------------------------------------------------------------------
  // Only the fields of an array access are needed here
  /* verilator lint_off UNUSEDSIGNAL */
  maint_req_t                      head_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            head_mine_s6;
  logic                            maint_hit_s6;
  logic                            maint_in_range_s6;
  logic                            maint_write_s6;
  logic                            maint_read_s6;
  logic                            repair_stale_s6;
  logic                            init_write_s6;
  logic       [LongPrefixIdxW-1:0] maint_index_s6;

  assign head_req = fabric_ram_head.req;
  assign head_mine_s6 = fabric_ram_head.valid && (head_req.mem == MEM_LP_ARRAY)
      && !fabric_ram_init.active;

  // The head stays up in the cycle after the access, which is masked
  assign maint_hit_s6 = head_mine_s6 && slot_is_bubble(
      slot_s6
  ) && seq_ge(
      slot_s6.seq, fabric_ram_head.min_seq
  ) && !array_fabric_done.valid;

  assign maint_in_range_s6 = (head_req.addr < MaintAddrW'(Entries));
  assign maint_index_s6 = LongPrefixIdxW'(head_req.addr);

  // A repair whose entry was rewritten since the error was seen is performed
  // without touching the entry, so it never undoes a newer write.
  assign repair_stale_s6 = (head_req.requester == REQ_REPAIR)
      && !entry_corr[maint_index_s6] && !entry_uncorr[maint_index_s6];

  assign maint_write_s6 = maint_hit_s6 && head_req.write && maint_in_range_s6 && !repair_stale_s6;
  assign maint_read_s6 = maint_hit_s6 && !head_req.write;
  assign init_write_s6 = fabric_ram_init.active && (fabric_ram_init.addr < MaintAddrW'(Entries));

  assign array_entry_write = maint_write_s6 || init_write_s6;
  assign array_entry_write_index = init_write_s6 ? LongPrefixIdxW'(fabric_ram_init.addr)
      : maint_index_s6;

  // DONE REGISTER
  maint_done_t done_s6;

  always_comb begin
    done_s6 = '0;
    if (maint_hit_s6) begin
      done_s6.valid   = 1'b1;
      done_s6.seq     = slot_s6.seq;
      done_s6.key_num = slot_s6.key_num;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      array_fabric_done <= '0;
    end else if (maint_hit_s6 || array_fabric_done.valid) begin
      array_fabric_done <= done_s6;
    end
  end

  // ---------------------------------------------------------------------------
  // WRITE
  // ---------------------------------------------------------------------------
  logic [LongPrefixW-1:0] write_data;
  logic [     CheckW-1:0] write_check_encoded;
  logic [     CheckW-1:0] write_check;

  assign write_data = init_write_s6 ? '0 : head_req.wdata[LongPrefixW-1:0];

  uaru_secded_enc #(
      .DataW(LongPrefixW)
  ) u_enc (
      .data (write_data),
      .check(write_check_encoded)
  );

  assign write_check = (head_req.raw && !init_write_s6) ? head_req.wcheck[CheckW-1:0]
      : write_check_encoded;

  // Each entry is a register of its own, so synthesis never sees a memory
  for (genvar e = 0; e < Entries; e++) begin : g_entry
    logic [LongPrefixW-1:0] data_q;
    logic [     CheckW-1:0] check_q;

    always_ff @(posedge clk) begin
      if (array_entry_write && (array_entry_write_index == LongPrefixIdxW'(e))) begin
        data_q  <= write_data;
        check_q <= write_check;
      end
    end

    assign entry_data[e]  = data_q;
    assign entry_check[e] = check_q;
  end

  // ---------------------------------------------------------------------------
  // MAINTENANCE READ
  // ---------------------------------------------------------------------------
  // No write can reach the array in the cycle after a read, so the word is
  // taken from the flops one cycle late, like a macro's output.
  logic                            maint_read_s7;
  logic                            maint_in_range_s7;
  logic                            maint_raw_s7;
  requester_e                      maint_requester_s7;
  logic       [    MaintAddrW-1:0] read_addr_s7;
  logic       [LongPrefixIdxW-1:0] read_index_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_read_s7 <= 1'b0;
    end else if (maint_read_s6 || maint_read_s7) begin
      maint_read_s7 <= maint_read_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (maint_read_s6) begin
      maint_in_range_s7  <= maint_in_range_s6;
      maint_raw_s7       <= head_req.raw;
      maint_requester_s7 <= head_req.requester;
      read_addr_s7       <= head_req.addr;
      read_index_s7      <= maint_index_s6;
    end
  end

  logic [LongPrefixW-1:0] stored_data_s7;
  logic [     CheckW-1:0] stored_check_s7;
  logic [     CheckW-1:0] syndrome_s7;
  logic                   err_corr_s7;
  logic                   err_uncorr_s7;

  always_comb begin
    stored_data_s7  = '0;
    stored_check_s7 = '0;
    syndrome_s7     = '0;
    err_corr_s7     = 1'b0;
    err_uncorr_s7   = 1'b0;
    if (maint_in_range_s7) begin
      stored_data_s7  = entry_data[read_index_s7];
      stored_check_s7 = entry_check[read_index_s7];
      syndrome_s7     = entry_syndrome[read_index_s7];
      err_corr_s7     = entry_corr[read_index_s7];
      err_uncorr_s7   = entry_uncorr[read_index_s7];
    end
  end

  maint_rsp_t rsp_s7;
  maint_rsp_t rsp_stored_s8;
  logic       rsp_correct_s8;

  always_comb begin
    rsp_s7 = '0;
    if (maint_read_s7) begin
      rsp_s7.valid      = 1'b1;
      rsp_s7.requester  = maint_requester_s7;
      rsp_s7.mem        = MEM_LP_ARRAY;
      rsp_s7.addr       = read_addr_s7;
      rsp_s7.err_corr   = err_corr_s7;
      rsp_s7.err_uncorr = err_uncorr_s7;
      rsp_s7.syndrome   = MaintCheckW'(syndrome_s7);
      rsp_s7.rcheck     = MaintCheckW'(stored_check_s7);
      rsp_s7.rdata      = MaintDataW'(stored_data_s7);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_stored_s8  <= '0;
      rsp_correct_s8 <= 1'b0;
    end else if (maint_read_s7 || rsp_stored_s8.valid) begin
      rsp_stored_s8  <= rsp_s7;
      rsp_correct_s8 <= maint_read_s7 && !maint_raw_s7;
    end
  end

  // Correction after the register, as in the SRAM wrapper
  logic [LongPrefixW-1:0] rsp_flip_s8;
  logic [     CheckW-1:0] rsp_syndrome_s8;

  assign rsp_syndrome_s8 = rsp_stored_s8.syndrome[CheckW-1:0];

  for (genvar i = 0; i < LongPrefixW; i++) begin : g_rsp_correct
    localparam logic [HammingW-1:0] Position = HammingW'(uaru_secded_pkg::data_position(i));
    assign rsp_flip_s8[i] = rsp_correct_s8 && rsp_syndrome_s8[HammingW] &&
        (rsp_syndrome_s8[HammingW-1:0] == Position);
  end

  always_comb begin
    array_fabric_rsp = rsp_stored_s8;
    array_fabric_rsp.rdata = rsp_stored_s8.rdata ^ MaintDataW'(rsp_flip_s8);
  end

  ecc_event_t ecc_s7;

  always_comb begin
    ecc_s7 = '0;
    if (maint_read_s7 && (err_corr_s7 || err_uncorr_s7)) begin
      ecc_s7.valid    = 1'b1;
      ecc_s7.uncorr   = err_uncorr_s7;
      ecc_s7.mem      = MEM_LP_ARRAY;
      ecc_s7.addr     = read_addr_s7;
      ecc_s7.syndrome = MaintCheckW'(syndrome_s7);
      ecc_s7.source   = (maint_requester_s7 == REQ_SCRUB) ? ECC_SRC_SCRUB : ECC_SRC_MAINT;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      array_fabric_ecc <= '0;
    end else if (ecc_s7.valid || array_fabric_ecc.valid) begin
      array_fabric_ecc <= ecc_s7;
    end
  end

  // ---------------------------------------------------------------------------
  // KEY COMPARE
  // ---------------------------------------------------------------------------
  // Lengths 65 to 127 only, so the upper half of the prefix is a plain compare
  // and the mask covers the lower half.
  logic [Entries-1:0] match_s6;

  for (genvar e = 0; e < Entries; e++) begin : g_compare
    logic             length_ok;
    logic [HalfW-1:0] low_mask;
    logic [      5:0] low_length;

    assign length_ok = (entry_fixed[e].length > PrefixLenW'(HalfW))
        && (entry_fixed[e].length < PrefixLenW'(AddrW));
    assign low_length = entry_fixed[e].length[5:0];
    assign low_mask = ~({HalfW{1'b1}} >> low_length);

    assign match_s6[e] = entry_fixed[e].valid && length_ok
        && (entry_fixed[e].vrf == lookup_array_vrf_s6)
        && (entry_fixed[e].prefix[AddrW-1:HalfW] == lookup_array_addr_s6[AddrW-1:HalfW])
        && ((lookup_array_addr_s6[HalfW-1:0] & low_mask) == entry_fixed[e].prefix[HalfW-1:0]);

    always_ff @(posedge clk) begin
      if (lookup_array_valid_s6) begin
        array_lookup_length_s7[e]   <= entry_fixed[e].length[LengthW-1:0];
        array_lookup_result_s7[e]   <= entry_fixed[e].result;
        array_lookup_syndrome_s7[e] <= entry_syndrome[e];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_array_valid_s6) begin
      array_lookup_match_s7  <= match_s6;
      array_lookup_err_s7    <= entry_corr | entry_uncorr;
      array_lookup_uncorr_s7 <= entry_uncorr;
    end
  end

endmodule
