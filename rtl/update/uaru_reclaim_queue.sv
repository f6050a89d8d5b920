// Detached blocks held until their commit bubble has passed the retire stage.
module uaru_reclaim_queue
  import uaru_pkg::*;
#(
    parameter int unsigned Depth = 64
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   engine_reclaim_push_valid,
    output logic                   reclaim_engine_push_ready,
    input  logic [            3:0] engine_reclaim_push_bank,
    input  logic [           16:0] engine_reclaim_push_addr,
    input  logic [BlockOrderW-1:0] engine_reclaim_push_order,
    input  logic [ BubbleSeqW-1:0] engine_reclaim_push_seq,
    input  logic [ BubbleSeqW-1:0] fabric_reclaim_retired_seq,
    output logic                   reclaim_alloc_free_valid,
    input  logic                   alloc_reclaim_free_ready,
    output logic [            3:0] reclaim_alloc_free_bank,
    output logic [           16:0] reclaim_alloc_free_addr,
    output logic [BlockOrderW-1:0] reclaim_alloc_free_order,
    output logic                   reclaim_engine_not_empty
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  typedef struct packed {
    logic [3:0]             bank;
    logic [16:0]            addr;
    logic [BlockOrderW-1:0] order;
    logic [BubbleSeqW-1:0]  seq;
  } entry_t;

  entry_t              push_entry;
  entry_t              head_entry;
  logic                push;
  logic                pop;
  logic                full;
  logic                empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [CountW-1:0] count;  // read by the bound checker only
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // ENTRIES IN COMMIT ORDER
  // ---------------------------------------------------------------------------
  assign push_entry = '{
          bank: engine_reclaim_push_bank,
          addr: engine_reclaim_push_addr,
          order: engine_reclaim_push_order,
          seq: engine_reclaim_push_seq
      };

  assign push = engine_reclaim_push_valid && !full;
  assign pop = reclaim_alloc_free_valid && alloc_reclaim_free_ready;

  uaru_fifo #(
      .Depth (Depth),
      .data_t(entry_t)
  ) u_entries (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (push),
      .push_data(push_entry),
      .pop      (pop),
      .pop_data (head_entry),
      .full     (full),
      .empty    (empty),
      .count    (count)
  );

  // ---------------------------------------------------------------------------
  // RELEASE
  // ---------------------------------------------------------------------------
  // Entries are pushed in commit order, so the head always has the oldest
  // commit bubble and nothing behind it can be due first.
  assign reclaim_engine_push_ready = !full;
  assign reclaim_engine_not_empty  = !empty;
  assign reclaim_alloc_free_valid  = !empty && seq_ge(fabric_reclaim_retired_seq, head_entry.seq);
  assign reclaim_alloc_free_bank   = head_entry.bank;
  assign reclaim_alloc_free_addr   = head_entry.addr;
  assign reclaim_alloc_free_order  = head_entry.order;

endmodule
