// AXI4-Lite register file, event counters and interrupt.
module uaru_csr_block
  import uaru_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // AXI4-Lite
    input  logic                         s_csr_axil_awvalid,
    output logic                         s_csr_axil_awready,
    input  logic        [  CsrAddrW-1:0] s_csr_axil_awaddr,
    // Protection bits are accepted and not checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [           2:0] s_csr_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         s_csr_axil_wvalid,
    output logic                         s_csr_axil_wready,
    input  logic        [  CsrDataW-1:0] s_csr_axil_wdata,
    input  logic        [           3:0] s_csr_axil_wstrb,
    output logic                         s_csr_axil_bvalid,
    input  logic                         s_csr_axil_bready,
    output logic        [           1:0] s_csr_axil_bresp,
    input  logic                         s_csr_axil_arvalid,
    output logic                         s_csr_axil_arready,
    input  logic        [  CsrAddrW-1:0] s_csr_axil_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [           2:0] s_csr_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         s_csr_axil_rvalid,
    input  logic                         s_csr_axil_rready,
    output logic        [  CsrDataW-1:0] s_csr_axil_rdata,
    output logic        [           1:0] s_csr_axil_rresp,
    output logic                         irq,
    // status inputs
    input  logic                         fabric_init_done,
    input  logic        [          31:0] fabric_csr_init_progress,
    input  logic                         seq_csr_busy,
    input  logic                         cpl_csr_stalled,
    input  logic        [          31:0] route_csr_alloc_free        [NumAllocator],
    input  logic        [          31:0] route_csr_host_routes,
    input  logic        [          31:0] route_csr_lp_routes,
    input  logic        [          31:0] route_csr_cuckoo_moves,
    input  logic        [ AclTables-1:0] intake_csr_acl_version,
    input  logic        [          31:0] scrub_csr_position,
    input  logic        [          31:0] scrub_csr_passes,
    // events
    input  logic                         intake_csr_key_accepted,
    input  logic                         intake_csr_bubble_forced,
    input  logic                         output_csr_result_sent,
    input  logic                         parser_csr_cmd_received,
    input  logic                         cpl_csr_sent,
    input  logic                         cpl_csr_bad_sent,
    // error log
    output logic                         csr_fabric_errlog_pop,
    output errlog_sel_e                  csr_fabric_errlog_pop_sel,
    output logic                         csr_fabric_errlog_clear,
    input  logic        [          63:0] fabric_csr_errlog_entry,
    input  logic        [          31:0] fabric_csr_errlog_status,
    input  logic        [          31:0] fabric_csr_ecc_corrected,
    input  logic        [          31:0] fabric_csr_ecc_uncorrectable,
    input  logic                         fabric_csr_irq_corrected,
    input  logic                         fabric_csr_irq_uncorrectable,
    input  logic                         fabric_csr_irq_overflow,
    // control outputs
    output profile_t    [NumProfile-1:0] csr_intake_profile,
    output logic        [           3:0] csr_route_move_limit,
    output logic        [           7:0] csr_route_bucket_budget,
    output logic                         csr_scrub_enable,
    output logic        [          15:0] csr_scrub_interval,
    output logic        [          15:0] csr_scrub_timer
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam int unsigned IrqW = 4;
  localparam int unsigned IrqCorrected = 0;
  localparam int unsigned IrqUncorrectable = 1;
  localparam int unsigned IrqOverflow = 2;
  localparam int unsigned IrqBadCommand = 3;
  localparam int unsigned ProfileIndexW = $clog2(NumProfile);
  localparam int unsigned AllocIndexW = $clog2(NumAllocator);
  localparam logic [31:0] ProfileReset = 32'h0000_0200;
  localparam int unsigned EventCounterW = 64;
  localparam int unsigned WordW = 32;
`ifdef UARU_SIZE_SMALL
  localparam logic SmallBuild = 1'b1;
`else
  localparam logic SmallBuild = 1'b0;
`endif
  localparam logic [31:0] ConfigValue = {15'd0, SmallBuild, 8'(ResultFifoDepth), 8'(Latency)};

  logic                     live_q;
  logic                     aw_held_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     CsrAddrW-1:0] aw_addr_q;  // byte offset ignored
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     w_held_q;
  logic [     CsrDataW-1:0] w_data_q;
  logic [              3:0] w_strb_q;
  logic                     write_fire;
  logic                     read_fire;
  logic                     ar_held_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     CsrAddrW-1:0] ar_addr_q;  // byte offset ignored
  /* verilator lint_on UNUSEDSIGNAL */
  logic [     CsrDataW-1:0] read_value;
  logic                     read_mapped;
  logic                     write_mapped;
  logic [     CsrDataW-1:0] byte_mask;
  logic [              3:0] move_limit_q;
  logic [              7:0] bucket_budget_q;
  logic [              3:0] move_limit_command_q;
  logic [              7:0] bucket_budget_command_q;
  logic                     scrub_enable_q;
  logic [             15:0] scrub_interval_q;
  logic [             15:0] scrub_timer_q;
  logic [         IrqW-1:0] irq_status_q;
  logic [         IrqW-1:0] irq_enable_q;
  logic [         IrqW-1:0] irq_set;
  logic [         IrqW-1:0] irq_clear;
  logic [         IrqW-1:0] irq_status_next;
  logic                     result_sent_q;
  logic [EventCounterW-1:0] keys_q;
  logic [EventCounterW-1:0] results_q;
  logic [        WordW-1:0] keys_hi_q;
  logic [        WordW-1:0] results_hi_q;
  logic [        WordW-1:0] bubbles_q;
  logic [        WordW-1:0] commands_q;
  logic [        WordW-1:0] completions_q;
  logic [        WordW-1:0] profile_q                         [NumProfile];
  logic                     status_busy;

  // Byte offsets within a word are ignored.
  function automatic logic csr_mapped(input logic [CsrAddrW-1:2] addr);
    logic [CsrAddrW-1:0] word_addr;
    word_addr = {addr, 2'b00};
    if (word_addr >= CsrProfileBase && word_addr < CsrProfileBase + CsrAddrW'(4 * NumProfile)) begin
      return 1'b1;
    end
    if (word_addr >= CsrAllocFreeBase &&
        word_addr < CsrAllocFreeBase + CsrAddrW'(4 * NumAllocator)) begin
      return 1'b1;
    end
    unique case (word_addr)
      CsrId, CsrVersion, CsrControl, CsrStatus, CsrInitProgress, CsrConfig, CsrMoveLimit,
      CsrIrqStatus, CsrIrqEnable, CsrKeysLo, CsrKeysHi, CsrResultsLo, CsrResultsHi, CsrBubbles,
      CsrCommands, CsrCompletions, CsrEccCorrected, CsrEccUncorrectable, CsrErrLogStatus,
      CsrErrLogEntry0, CsrErrLogEntry1, CsrErrLogPop, CsrBucketBudget, CsrScrubControl,
      CsrScrubInterval, CsrScrubTimer, CsrScrubPosition, CsrHostRoutes, CsrLongPrefixRoutes,
      CsrAclVersionLo, CsrAclVersionHi, CsrScrubPasses, CsrCuckooMoves:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // HANDSHAKES
  // Ready rises one clock after reset is released, so no transfer is taken
  // while the block is in reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else if (!live_q) live_q <= 1'b1;
  end

  assign s_csr_axil_awready = live_q && !aw_held_q;
  assign s_csr_axil_wready = live_q && !w_held_q;
  assign s_csr_axil_arready = live_q && !ar_held_q && !s_csr_axil_rvalid;
  assign write_fire = aw_held_q && w_held_q && !s_csr_axil_bvalid;
  assign read_fire = s_csr_axil_arvalid && s_csr_axil_arready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
    end else if (s_csr_axil_awvalid && s_csr_axil_awready) begin
      aw_held_q <= 1'b1;
      aw_addr_q <= s_csr_axil_awaddr;
    end else if (write_fire) begin
      aw_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_held_q <= 1'b0;
      w_data_q <= '0;
      w_strb_q <= '0;
    end else if (s_csr_axil_wvalid && s_csr_axil_wready) begin
      w_held_q <= 1'b1;
      w_data_q <= s_csr_axil_wdata;
      w_strb_q <= s_csr_axil_wstrb;
    end else if (write_fire) begin
      w_held_q <= 1'b0;
    end
  end

  // The read address is held for one cycle, and the read multiplexer works
  // from the held copy, so no port reaches it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q <= 1'b0;
      ar_addr_q <= '0;
    end else if (read_fire) begin
      ar_held_q <= 1'b1;
      ar_addr_q <= s_csr_axil_araddr;
    end else if (ar_held_q) begin
      ar_held_q <= 1'b0;
    end
  end

  assign write_mapped = csr_mapped(aw_addr_q[CsrAddrW-1:2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_csr_axil_bvalid <= 1'b0;
      s_csr_axil_bresp  <= RespOkay;
    end else if (write_fire) begin
      s_csr_axil_bvalid <= 1'b1;
      s_csr_axil_bresp  <= write_mapped ? RespOkay : RespSlvErr;
    end else if (s_csr_axil_bready) begin
      s_csr_axil_bvalid <= 1'b0;
    end
  end

  always_comb begin
    for (int lane = 0; lane < 4; lane++) byte_mask[8*lane+:8] = {8{w_strb_q[lane]}};
  end

  // WRITABLE REGISTERS
  function automatic logic write_hits(input logic [CsrAddrW-1:0] target);
    return write_fire && ({aw_addr_q[CsrAddrW-1:2], 2'b00} == target);
  endfunction

  function automatic logic read_hits(input logic [CsrAddrW-1:0] target);
    return ar_held_q && ({ar_addr_q[CsrAddrW-1:2], 2'b00} == target);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) move_limit_q <= MoveLimitDefault;
    else if (write_hits(CsrMoveLimit) && w_strb_q[0]) move_limit_q <= w_data_q[3:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bucket_budget_q <= BucketBudgetDefault;
    else if (write_hits(CsrBucketBudget) && w_strb_q[0]) bucket_budget_q <= w_data_q[7:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scrub_enable_q <= 1'b0;
    else if (write_hits(CsrScrubControl) && w_strb_q[0]) scrub_enable_q <= w_data_q[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_interval_q <= ScrubIntervalDefault;
    end else if (write_hits(CsrScrubInterval)) begin
      scrub_interval_q <= (scrub_interval_q & ~byte_mask[15:0]) | (w_data_q[15:0] & byte_mask[15:0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_timer_q <= '0;
    end else if (write_hits(CsrScrubTimer)) begin
      scrub_timer_q <= (scrub_timer_q & ~byte_mask[15:0]) | (w_data_q[15:0] & byte_mask[15:0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) irq_enable_q <= '0;
    else if (write_hits(CsrIrqEnable) && w_strb_q[0]) irq_enable_q <= w_data_q[IrqW-1:0];
  end

  for (genvar index = 0; index < NumProfile; index++) begin : gen_profile
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) profile_q[index] <= ProfileReset;
      else if (write_hits(CsrProfileBase + CsrAddrW'(4 * index))) begin
        profile_q[index] <= (profile_q[index] & ~byte_mask) | (w_data_q & byte_mask);
      end
    end
    assign csr_intake_profile[index] = profile_t'(profile_q[index]);
  end

  // The route engine gets the limits as they stood when the running command
  // started, so a write during a command applies from the next one on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_limit_command_q    <= MoveLimitDefault;
      bucket_budget_command_q <= BucketBudgetDefault;
    end else if (!seq_csr_busy) begin
      move_limit_command_q    <= move_limit_q;
      bucket_budget_command_q <= bucket_budget_q;
    end
  end

  assign csr_route_move_limit = move_limit_command_q;
  assign csr_route_bucket_budget = bucket_budget_command_q;
  assign csr_scrub_enable = scrub_enable_q;
  assign csr_scrub_interval = scrub_interval_q;
  assign csr_scrub_timer = scrub_timer_q;

  // COMMAND PULSES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_fabric_errlog_clear <= 1'b0;
      csr_fabric_errlog_pop   <= 1'b0;
    end else if (csr_fabric_errlog_clear || csr_fabric_errlog_pop || write_fire) begin
      csr_fabric_errlog_clear <= write_hits(CsrControl) && w_strb_q[0] && w_data_q[0];
      csr_fabric_errlog_pop   <= write_hits(CsrErrLogPop) && w_strb_q[0];
    end
  end

  // ERROR LOG SNAPSHOT
  // Only the repeat count and the type of the entry shown are decoded
  /* verilator lint_off UNUSEDSIGNAL */
  errlog_entry_t             errlog_shown;
  /* verilator lint_on UNUSEDSIGNAL */
  errlog_sel_e               errlog_shown_sel;
  logic                      errlog_entry0_read;
  errlog_sel_e               errlog_view_q;  // ERRLOG_SHOWN while no snapshot is held
  logic          [WordW-1:0] errlog_high_q;

  // A read of ERRLOG_ENTRY0 keeps the upper half of the entry it returns and
  // the log it came from, for ERRLOG_ENTRY1 and ERRLOG_POP. A pop or clear
  // ends the snapshot and wins over one taken in its own cycle, because that
  // read returned the log as it stood before the pop.
  assign errlog_shown = errlog_entry_t'(fabric_csr_errlog_entry);
  assign errlog_entry0_read = read_hits(CsrErrLogEntry0);

  // A logged entry has a repeat count of at least one, and the view is zero
  // only while both logs are empty.
  always_comb begin
    if (errlog_shown.repeat_count == '0) errlog_shown_sel = ERRLOG_NONE;
    else if (errlog_shown.uncorr) errlog_shown_sel = ERRLOG_UNCORR;
    else errlog_shown_sel = ERRLOG_CORR;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) errlog_view_q <= ERRLOG_SHOWN;
    else if (csr_fabric_errlog_pop || csr_fabric_errlog_clear) errlog_view_q <= ERRLOG_SHOWN;
    else if (errlog_entry0_read) errlog_view_q <= errlog_shown_sel;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) errlog_high_q <= '0;
    else if (errlog_entry0_read) errlog_high_q <= fabric_csr_errlog_entry[63:32];
  end

  // An ERRLOG_ENTRY0 read that samples the log in the cycle of the pop returns
  // the entry shown now, so the pop takes that entry and not an older snapshot.
  assign csr_fabric_errlog_pop_sel = errlog_entry0_read ? ERRLOG_SHOWN : errlog_view_q;

  // INTERRUPT
  // A new event wins over a write-one-to-clear of the same bit in one cycle.
  assign irq_set[IrqCorrected] = fabric_csr_irq_corrected;
  assign irq_set[IrqUncorrectable] = fabric_csr_irq_uncorrectable;
  assign irq_set[IrqOverflow] = fabric_csr_irq_overflow;
  assign irq_set[IrqBadCommand] = cpl_csr_bad_sent;
  assign irq_clear = (write_hits(CsrIrqStatus) && w_strb_q[0]) ? w_data_q[IrqW-1:0] : '0;
  assign irq_status_next = (irq_status_q & ~irq_clear) | irq_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) irq_status_q <= '0;
    else if (irq_status_next != irq_status_q) irq_status_q <= irq_status_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) irq <= 1'b0;
    else if (irq != |(irq_status_next & irq_enable_q)) irq <= |(irq_status_next & irq_enable_q);
  end

  // EVENT COUNTERS
  // Only the result handshake arrives in its own cycle, so only it is
  // registered here. The other four pulses already come from flops one clock
  // after their transfer, and a second register would move their counters a
  // clock behind the read sampling point.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) result_sent_q <= 1'b0;
    else if (result_sent_q != output_csr_result_sent) result_sent_q <= output_csr_result_sent;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) keys_q <= '0;
    else if (intake_csr_key_accepted) keys_q <= keys_q + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) results_q <= '0;
    else if (result_sent_q) results_q <= results_q + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bubbles_q <= '0;
    else if (intake_csr_bubble_forced) bubbles_q <= bubbles_q + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) commands_q <= '0;
    else if (parser_csr_cmd_received) commands_q <= commands_q + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) completions_q <= '0;
    else if (cpl_csr_sent) completions_q <= completions_q + 1'b1;
  end

  // Reading a low half freezes the high half of the same instant.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keys_hi_q <= '0;
    end else if (read_hits(CsrKeysLo)) begin
      keys_hi_q <= keys_q[EventCounterW-1:WordW];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      results_hi_q <= '0;
    end else if (read_hits(CsrResultsLo)) begin
      results_hi_q <= results_q[EventCounterW-1:WordW];
    end
  end

  // READ MUX
  assign status_busy = seq_csr_busy;

  always_comb begin
    logic [CsrAddrW-1:0] word_addr;
    word_addr   = {ar_addr_q[CsrAddrW-1:2], 2'b00};
    read_mapped = csr_mapped(ar_addr_q[CsrAddrW-1:2]);
    read_value  = '0;
    if (word_addr >= CsrProfileBase && word_addr < CsrProfileBase + CsrAddrW'(4 * NumProfile)) begin
      read_value = profile_q[word_addr[ProfileIndexW+1:2]];
    end else if (word_addr >= CsrAllocFreeBase &&
                 word_addr < CsrAllocFreeBase + CsrAddrW'(4 * NumAllocator)) begin
      read_value = route_csr_alloc_free[word_addr[AllocIndexW+1:2]];
    end else begin
      unique case (word_addr)
        CsrId: read_value = IdValue;
        CsrVersion: read_value = VersionValue;
        CsrStatus: read_value = {29'd0, cpl_csr_stalled, status_busy, fabric_init_done};
        CsrInitProgress: read_value = fabric_csr_init_progress;
        CsrConfig: read_value = ConfigValue;
        CsrMoveLimit: read_value = 32'(move_limit_q);
        CsrIrqStatus: read_value = 32'(irq_status_q);
        CsrIrqEnable: read_value = 32'(irq_enable_q);
        CsrKeysLo: read_value = keys_q[WordW-1:0];
        CsrKeysHi: read_value = keys_hi_q;
        CsrResultsLo: read_value = results_q[WordW-1:0];
        CsrResultsHi: read_value = results_hi_q;
        CsrBubbles: read_value = bubbles_q;
        CsrCommands: read_value = commands_q;
        CsrCompletions: read_value = completions_q;
        CsrEccCorrected: read_value = fabric_csr_ecc_corrected;
        CsrEccUncorrectable: read_value = fabric_csr_ecc_uncorrectable;
        CsrErrLogStatus: read_value = fabric_csr_errlog_status;
        CsrErrLogEntry0: read_value = fabric_csr_errlog_entry[31:0];
        CsrErrLogEntry1: begin
          read_value = (errlog_view_q != ERRLOG_SHOWN) ? errlog_high_q :
              fabric_csr_errlog_entry[63:32];
        end
        CsrBucketBudget: read_value = 32'(bucket_budget_q);
        CsrScrubControl: read_value = 32'(scrub_enable_q);
        CsrScrubInterval: read_value = 32'(scrub_interval_q);
        CsrScrubTimer: read_value = 32'(scrub_timer_q);
        CsrScrubPosition: read_value = scrub_csr_position;
        CsrHostRoutes: read_value = route_csr_host_routes;
        CsrLongPrefixRoutes: read_value = route_csr_lp_routes;
        CsrAclVersionLo: read_value = intake_csr_acl_version[31:0];
        CsrAclVersionHi: read_value = intake_csr_acl_version[63:32];
        CsrScrubPasses: read_value = scrub_csr_passes;
        CsrCuckooMoves: read_value = route_csr_cuckoo_moves;
        default: read_value = '0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_csr_axil_rvalid <= 1'b0;
      s_csr_axil_rdata  <= '0;
      s_csr_axil_rresp  <= RespOkay;
    end else if (ar_held_q) begin
      s_csr_axil_rvalid <= 1'b1;
      s_csr_axil_rdata  <= read_value;
      s_csr_axil_rresp  <= read_mapped ? RespOkay : RespSlvErr;
    end else if (s_csr_axil_rready) begin
      s_csr_axil_rvalid <= 1'b0;
    end
  end

endmodule
