// ECC error counters and the two error log queues read through the CSRs.
module uaru_error_log
  import uaru_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  ecc_event_t         ram_fabric_ecc              [NumEccPort],
    input  logic               csr_fabric_errlog_pop,
    input  errlog_sel_e        csr_fabric_errlog_pop_sel,
    input  logic               csr_fabric_errlog_clear,
    output logic        [63:0] fabric_csr_errlog_entry,
    output logic        [31:0] fabric_csr_errlog_status,
    output logic        [31:0] fabric_csr_ecc_corrected,
    output logic        [31:0] fabric_csr_ecc_uncorrectable,
    output logic               fabric_csr_irq_corrected,
    output logic               fabric_csr_irq_uncorrectable,
    output logic               fabric_csr_irq_overflow
);

  localparam int unsigned LogDepth = 16;
  localparam int unsigned LogCountW = $clog2(LogDepth + 1);
  localparam int unsigned EventCountW = $clog2(NumEccPort + 1);

  // GROUP PICK
  // The ports are picked in groups of eight and the groups in the next cycle,
  // so no stage selects across all ports. Both types are counted in full, and
  // the lowest port of each type is logged.
  localparam int unsigned GroupSize = 8;
  localparam int unsigned NumGroup = (NumEccPort + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupCountW = $clog2(GroupSize + 1);

  ecc_event_t                   group_corr           [NumGroup];
  ecc_event_t                   group_uncorr         [NumGroup];
  logic       [GroupCountW-1:0] group_count_corr     [NumGroup];
  logic       [GroupCountW-1:0] group_count_uncorr   [NumGroup];
  ecc_event_t                   group_corr_q         [NumGroup];  // valid bit unused
  ecc_event_t                   group_uncorr_q       [NumGroup];
  logic       [   NumGroup-1:0] group_corr_valid_q;
  logic       [   NumGroup-1:0] group_uncorr_valid_q;
  logic       [GroupCountW-1:0] group_count_corr_q   [NumGroup];
  logic       [GroupCountW-1:0] group_count_uncorr_q [NumGroup];
  logic       [   NumGroup-1:0] group_seen;
  logic       [   NumGroup-1:0] group_seen_q;

  for (genvar g = 0; g < NumGroup; g++) begin : g_group
    always_comb begin
      group_corr[g] = '0;
      group_uncorr[g] = '0;
      group_count_corr[g] = '0;
      group_count_uncorr[g] = '0;
      for (int unsigned i = g * GroupSize; i < (g + 1) * GroupSize && i < NumEccPort; i++) begin
        if (ram_fabric_ecc[i].valid && ram_fabric_ecc[i].uncorr) begin
          group_count_uncorr[g] = group_count_uncorr[g] + 1'b1;
          if (!group_uncorr[g].valid) group_uncorr[g] = ram_fabric_ecc[i];
        end
        if (ram_fabric_ecc[i].valid && !ram_fabric_ecc[i].uncorr) begin
          group_count_corr[g] = group_count_corr[g] + 1'b1;
          if (!group_corr[g].valid) group_corr[g] = ram_fabric_ecc[i];
        end
      end
    end

    assign group_seen[g] = group_corr[g].valid || group_uncorr[g].valid;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_seen_q[g]         <= 1'b0;
        group_corr_valid_q[g]   <= 1'b0;
        group_uncorr_valid_q[g] <= 1'b0;
        group_count_corr_q[g]   <= '0;
        group_count_uncorr_q[g] <= '0;
      end else if (group_seen[g] || group_seen_q[g]) begin
        group_seen_q[g]         <= group_seen[g];
        group_corr_valid_q[g]   <= group_corr[g].valid;
        group_uncorr_valid_q[g] <= group_uncorr[g].valid;
        group_count_corr_q[g]   <= group_count_corr[g];
        group_count_uncorr_q[g] <= group_count_uncorr[g];
      end
    end

    // Event fields are read only with their valid bit
    always_ff @(posedge clk) begin
      if (group_corr[g].valid) group_corr_q[g] <= group_corr[g];
    end

    always_ff @(posedge clk) begin
      if (group_uncorr[g].valid) group_uncorr_q[g] <= group_uncorr[g];
    end
  end

  // FINAL PICK
  ecc_event_t                   pick_corr;
  ecc_event_t                   pick_uncorr;
  logic       [EventCountW-1:0] count_corr;
  logic       [EventCountW-1:0] count_uncorr;

  always_comb begin
    pick_corr = '0;
    pick_uncorr = '0;
    count_corr = '0;
    count_uncorr = '0;
    for (int unsigned g = 0; g < NumGroup; g++) begin
      count_corr   = count_corr + EventCountW'(group_count_corr_q[g]);
      count_uncorr = count_uncorr + EventCountW'(group_count_uncorr_q[g]);
      if (!pick_corr.valid && group_corr_valid_q[g]) pick_corr = group_corr_q[g];
      if (!pick_uncorr.valid && group_uncorr_valid_q[g]) pick_uncorr = group_uncorr_q[g];
    end
  end

  ecc_event_t                   event_corr_q;
  ecc_event_t                   event_uncorr_q;
  logic       [EventCountW-1:0] count_corr_q;
  logic       [EventCountW-1:0] count_uncorr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_corr_q   <= '0;
      count_uncorr_q <= '0;
    end else if ((count_corr != '0) || (count_uncorr != '0) ||
                 (count_corr_q != '0) || (count_uncorr_q != '0)) begin
      count_corr_q   <= count_corr;
      count_uncorr_q <= count_uncorr;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_corr.valid) event_corr_q <= pick_corr;
  end

  always_ff @(posedge clk) begin
    if (pick_uncorr.valid) event_uncorr_q <= pick_uncorr;
  end

  // COUNTERS
  function automatic logic [31:0] add_saturate(input logic [31:0] total,
                                               input logic [EventCountW-1:0] increment);
    logic [32:0] sum;
    sum = {1'b0, total} + 33'(increment);
    return sum[32] ? '1 : sum[31:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fabric_csr_ecc_corrected <= '0;
    end else if (count_corr_q != '0) begin
      fabric_csr_ecc_corrected <= add_saturate(fabric_csr_ecc_corrected, count_corr_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fabric_csr_ecc_uncorrectable <= '0;
    end else if (count_uncorr_q != '0) begin
      fabric_csr_ecc_uncorrectable <= add_saturate(fabric_csr_ecc_uncorrectable, count_uncorr_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fabric_csr_irq_corrected     <= 1'b0;
      fabric_csr_irq_uncorrectable <= 1'b0;
    end else if ((count_corr_q != '0) || (count_uncorr_q != '0) || fabric_csr_irq_corrected ||
                 fabric_csr_irq_uncorrectable) begin
      fabric_csr_irq_corrected     <= (count_corr_q != '0);
      fabric_csr_irq_uncorrectable <= (count_uncorr_q != '0);
    end
  end

  // LOG QUEUES
  logic [         63:0] uncorr_head;
  logic [         63:0] corr_head;
  logic                 uncorr_empty;
  logic                 corr_empty;
  logic [LogCountW-1:0] uncorr_count;
  logic [LogCountW-1:0] corr_count;
  logic                 uncorr_overflow;
  logic                 corr_overflow;
  logic                 uncorr_overflow_pulse;
  logic                 corr_overflow_pulse;
  logic                 pop_uncorr;
  logic                 pop_corr;

  // POP SELECT
  // A snapshot taken by an ERRLOG_ENTRY0 read names its log, and the pop then
  // leaves the other log alone even when the entry shown has changed since.
  assign pop_uncorr = csr_fabric_errlog_pop && (csr_fabric_errlog_pop_sel == ERRLOG_UNCORR ||
                                                (csr_fabric_errlog_pop_sel == ERRLOG_SHOWN &&
                                                 !uncorr_empty));
  assign pop_corr = csr_fabric_errlog_pop && (csr_fabric_errlog_pop_sel == ERRLOG_CORR ||
                                              (csr_fabric_errlog_pop_sel == ERRLOG_SHOWN &&
                                               uncorr_empty));

  uaru_error_queue #(
      .Depth(LogDepth)
  ) u_uncorr_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (csr_fabric_errlog_clear),
      .event_valid   (count_uncorr_q != '0),
      .event_data    (event_uncorr_q),
      .event_lost    (count_uncorr_q > EventCountW'(1)),
      .pop           (pop_uncorr),
      .head_entry    (uncorr_head),
      .empty         (uncorr_empty),
      .count         (uncorr_count),
      .overflow      (uncorr_overflow),
      .overflow_pulse(uncorr_overflow_pulse)
  );

  uaru_error_queue #(
      .Depth(LogDepth)
  ) u_corr_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (csr_fabric_errlog_clear),
      .event_valid   (count_corr_q != '0),
      .event_data    (event_corr_q),
      .event_lost    (count_corr_q > EventCountW'(1)),
      .pop           (pop_corr),
      .head_entry    (corr_head),
      .empty         (corr_empty),
      .count         (corr_count),
      .overflow      (corr_overflow),
      .overflow_pulse(corr_overflow_pulse)
  );

  // CSR VIEW
  assign fabric_csr_errlog_entry = !uncorr_empty ? uncorr_head : (corr_empty ? '0 : corr_head);

  always_comb begin
    fabric_csr_errlog_status       = '0;
    fabric_csr_errlog_status[7:0]  = 8'(uncorr_count);
    fabric_csr_errlog_status[15:8] = 8'(corr_count);
    fabric_csr_errlog_status[16]   = uncorr_overflow;
    fabric_csr_errlog_status[17]   = corr_overflow;
  end

  assign fabric_csr_irq_overflow = uncorr_overflow_pulse || corr_overflow_pulse;

endmodule
