// Error log FIFO of one error type that folds repeats of its newest entry.
module uaru_error_queue
  import uaru_pkg::*;
#(
    parameter  int unsigned Depth  = 16,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,  // empty the queue and clear the overflow flag
    input logic event_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input ecc_event_t event_data,  // its own valid bit is not used
    /* verilator lint_on UNUSEDSIGNAL */
    input logic event_lost,  // another event of this type was dropped this cycle
    input logic pop,
    output logic [63:0] head_entry,
    output logic empty,
    output logic [CountW-1:0] count,
    output logic overflow,  // sticky until clear
    output logic overflow_pulse
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam logic [ErrLogRepeatW-1:0] RepeatMax = '1;

  if (Depth != 2 ** PtrW) begin : gen_bad_depth
    $error("uaru_error_queue depth must be a power of two");
  end

  errlog_entry_t            entries    [Depth];
  logic          [PtrW-1:0] write_ptr;
  logic          [PtrW-1:0] read_ptr;
  logic          [PtrW-1:0] newest_ptr;
  // Only the memory and address of the newest entry are compared
  /* verilator lint_off UNUSEDSIGNAL */
  errlog_entry_t            newest;
  /* verilator lint_on UNUSEDSIGNAL */
  errlog_entry_t            new_entry;
  logic                     full;
  logic                     pop_head;
  logic                     merge;
  logic                     push;
  logic                     drop;

  assign full = (count == CountW'(Depth));
  assign empty = (count == '0);
  assign pop_head = pop && !empty;
  assign newest_ptr = write_ptr - 1'b1;
  assign newest = entries[newest_ptr];
  assign head_entry = entries[read_ptr];

  // MERGE OR PUSH
  // A repeat of the newest entry only counts, unless that entry leaves now
  assign merge = event_valid && !clear && !empty && !(pop_head && (count == CountW'(1))) &&
      (newest.mem == event_data.mem) && (newest.addr == event_data.addr);
  assign push = event_valid && !merge && (clear || !full || pop_head);
  assign drop = event_valid && !merge && !push;

  always_comb begin
    new_entry              = '0;
    new_entry.repeat_count = ErrLogRepeatW'(1);
    new_entry.source       = event_data.source;
    new_entry.uncorr       = event_data.uncorr;
    new_entry.syndrome     = event_data.syndrome;
    new_entry.addr         = event_data.addr;
    new_entry.mem          = event_data.mem;
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) begin
      entries[clear?'0 : write_ptr] <= new_entry;
    end else if (merge && (newest.repeat_count != RepeatMax)) begin
      entries[newest_ptr].repeat_count <= newest.repeat_count + 1'b1;
    end
  end

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else if (clear) begin
      write_ptr <= PtrW'(push);
      read_ptr  <= '0;
      count     <= CountW'(push);
    end else if (push || pop_head) begin
      write_ptr <= write_ptr + PtrW'(push);
      read_ptr  <= read_ptr + PtrW'(pop_head);
      count     <= count + CountW'(push) - CountW'(pop_head);
    end
  end

  // OVERFLOW
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow       <= 1'b0;
      overflow_pulse <= 1'b0;
    end else if (clear || drop || event_lost || overflow_pulse) begin
      overflow_pulse <= drop || event_lost;
      if (clear || drop || event_lost) overflow <= drop || event_lost;
    end
  end

endmodule
