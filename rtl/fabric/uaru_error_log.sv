// ECC error counters and the two error log queues read through the CSRs.
module uaru_error_log
  import uaru_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  ecc_event_t        ram_fabric_ecc              [NumEccPort],
    input  logic              csr_fabric_errlog_pop,
    input  logic              csr_fabric_errlog_clear,
    output logic       [63:0] fabric_csr_errlog_entry,
    output logic       [31:0] fabric_csr_errlog_status,
    output logic       [31:0] fabric_csr_ecc_corrected,
    output logic       [31:0] fabric_csr_ecc_uncorrectable,
    output logic              fabric_csr_irq_corrected,
    output logic              fabric_csr_irq_uncorrectable,
    output logic              fabric_csr_irq_overflow
);

  localparam int unsigned LogDepth = 16;
  localparam int unsigned LogCountW = $clog2(LogDepth + 1);
  localparam int unsigned EventCountW = $clog2(NumEccPort + 1);

  // PICK STAGE
  // Both types are counted in full, and the lowest port of each type is logged
  ecc_event_t                   pick_corr;
  ecc_event_t                   pick_uncorr;
  logic       [EventCountW-1:0] count_corr;
  logic       [EventCountW-1:0] count_uncorr;

  always_comb begin
    pick_corr = '0;
    pick_uncorr = '0;
    count_corr = '0;
    count_uncorr = '0;
    for (int unsigned i = 0; i < NumEccPort; i++) begin
      if (ram_fabric_ecc[i].valid && ram_fabric_ecc[i].uncorr) begin
        count_uncorr = count_uncorr + 1'b1;
        if (!pick_uncorr.valid) pick_uncorr = ram_fabric_ecc[i];
      end
      if (ram_fabric_ecc[i].valid && !ram_fabric_ecc[i].uncorr) begin
        count_corr = count_corr + 1'b1;
        if (!pick_corr.valid) pick_corr = ram_fabric_ecc[i];
      end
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

  uaru_error_queue #(
      .Depth(LogDepth)
  ) u_uncorr_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (csr_fabric_errlog_clear),
      .event_valid   (count_uncorr_q != '0),
      .event_data    (event_uncorr_q),
      .event_lost    (count_uncorr_q > EventCountW'(1)),
      .pop           (csr_fabric_errlog_pop && !uncorr_empty),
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
      .pop           (csr_fabric_errlog_pop && uncorr_empty),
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
