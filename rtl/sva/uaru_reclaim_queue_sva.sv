// Release rule, order and bounded waits of the reclaim queue.
/* verilator lint_off SYNCASYNCNET */
module uaru_reclaim_queue_sva
  import uaru_pkg::*;
#(
    parameter int unsigned Depth = 64,
    parameter int unsigned HoldLimit = 256,  // released head refused by the allocator
    parameter int unsigned GraceLimit = 1024,  // head waiting for its bubble to retire
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned EntryW = 4 + 17 + BlockOrderW + BubbleSeqW
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   engine_reclaim_push_valid,
    input logic                   reclaim_engine_push_ready,
    input logic [     EntryW-1:0] push_entry,
    input logic [ BubbleSeqW-1:0] engine_reclaim_push_seq,
    input logic [ BubbleSeqW-1:0] fabric_reclaim_retired_seq,
    input logic                   reclaim_alloc_free_valid,
    input logic                   alloc_reclaim_free_ready,
    input logic [            3:0] reclaim_alloc_free_bank,
    input logic [           16:0] reclaim_alloc_free_addr,
    input logic [BlockOrderW-1:0] reclaim_alloc_free_order,
    input logic                   reclaim_engine_not_empty,
    input logic [ BubbleSeqW-1:0] head_seq,
    input logic                   empty,
    input logic [     CountW-1:0] count
);

  logic head_due;

  assign head_due = !empty && seq_ge(fabric_reclaim_retired_seq, head_seq);

  // ---------------------------------------------------------------------------
  // RELEASE RULE
  // ---------------------------------------------------------------------------
  // never before the commit bubble has retired
  assert property (@(posedge clk) disable iff (!rst_n) !(reclaim_alloc_free_valid && !head_due));

  // and at once after
  assert property (@(posedge clk) disable iff (!rst_n) !(head_due && !reclaim_alloc_free_valid));

  assert property (@(posedge clk) disable iff (!rst_n) reclaim_engine_not_empty == (count != '0));

  assert property (@(posedge clk) disable iff (!rst_n)
      reclaim_engine_push_ready == (int'(count) < Depth));

  // ---------------------------------------------------------------------------
  // BOUNDED WAITS
  // ---------------------------------------------------------------------------
  // The head must leave long before the 16-bit sequence numbers could wrap
  // past it, so both waits are bounded far below 2**15 bubbles.
  logic [ $clog2(HoldLimit+1)-1:0] hold_q;
  logic [$clog2(GraceLimit+1)-1:0] grace_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q  <= '0;
      grace_q <= '0;
    end else begin
      if (reclaim_alloc_free_valid && !alloc_reclaim_free_ready && int'(hold_q) < HoldLimit) begin
        hold_q <= hold_q + 1'b1;
      end else if (!reclaim_alloc_free_valid || alloc_reclaim_free_ready) begin
        hold_q <= '0;
      end
      if (!empty && !head_due && int'(grace_q) < GraceLimit) grace_q <= grace_q + 1'b1;
      else if (empty || head_due) grace_q <= '0;
    end
  end

  // Both bounds rest on the engine and the fabric, so the formal runs, which
  // leave those free, leave them out.
`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n) int'(hold_q) < HoldLimit);

  assert property (@(posedge clk) disable iff (!rst_n) int'(grace_q) < GraceLimit);
`endif

  // ---------------------------------------------------------------------------
  // ORDER, NO LOSS, NO DUPLICATE
  // ---------------------------------------------------------------------------
  // Counted at the ports: an entry is in the queue from the accepting push edge
  // to the accepting release edge. One accepted entry at a time is followed to
  // the output. The formal runs pick it freely, simulation from an LFSR.
  logic              push_accept;
  logic              release_accept;
  logic [EntryW-1:0] release_entry;
  logic [CountW-1:0] held_q;
  logic              pick;
  logic              tracking_q;
  logic              track_start;
  logic [EntryW-1:0] tracked_q;
  logic [CountW-1:0] ahead_q;

  assign push_accept = engine_reclaim_push_valid && reclaim_engine_push_ready;
  assign release_accept = reclaim_alloc_free_valid && alloc_reclaim_free_ready;
  assign release_entry = {
    reclaim_alloc_free_bank, reclaim_alloc_free_addr, reclaim_alloc_free_order, head_seq
  };

`ifdef FORMAL
  logic pick_free;  // left undriven, made a free input by the formal script
  assign pick = pick_free;
`else
  logic [15:0] lfsr_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lfsr_q <= 16'hACE1;
    else if (push_accept)
      lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
  end
  assign pick = lfsr_q[0];
`endif

  assign track_start = !tracking_q && push_accept && pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      tracking_q <= 1'b0;
      ahead_q <= '0;
    end else begin
      held_q <= held_q + CountW'(push_accept) - CountW'(release_accept);
      if (track_start) begin
        tracking_q <= 1'b1;
        ahead_q <= held_q - CountW'(release_accept);
      end else if (tracking_q && release_accept) begin
        if (ahead_q == '0) tracking_q <= 1'b0;
        else ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (track_start) tracked_q <= push_entry;
  end

  // the followed entry leaves unchanged, in its turn, and only after its bubble retired
  assert property (@(posedge clk) disable iff (!rst_n)
      !(tracking_q && release_accept && ahead_q == '0 && release_entry != tracked_q));

  assert property (@(posedge clk) disable iff (!rst_n)
      !(tracking_q && release_accept && ahead_q == '0 &&
        !seq_ge(
      fabric_reclaim_retired_seq, tracked_q[BubbleSeqW-1:0]
  )));

  assert property (@(posedge clk) disable iff (!rst_n) !(tracking_q && ahead_q >= held_q));

  assert property (@(posedge clk) disable iff (!rst_n) held_q == count);

  assert property (@(posedge clk) disable iff (!rst_n) !(reclaim_alloc_free_valid && held_q == '0));

  // ---------------------------------------------------------------------------
  // ENGINE SIDE
  // ---------------------------------------------------------------------------
  // Pushes hold while refused and come in commit order. Assumed by the formal
  // runs, checked in simulation.
  logic                  push_wait_q;
  logic [    EntryW-1:0] push_prev_q;
  logic [BubbleSeqW-1:0] last_seq_q;
  logic                  env_push_stable;
  logic                  env_push_order;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_wait_q <= 1'b0;
    end else begin
      push_wait_q <= engine_reclaim_push_valid && !reclaim_engine_push_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_reclaim_push_valid) push_prev_q <= push_entry;
    if (push_accept) last_seq_q <= engine_reclaim_push_seq;
  end

  assign env_push_stable = !(push_wait_q &&
      !(engine_reclaim_push_valid && push_entry == push_prev_q));
  // Sequence numbers wrap, so the order is checked only against a push still held, which
  // is the last push
  assign env_push_order = !(push_accept && held_q != '0 && !seq_ge(
      engine_reclaim_push_seq, last_seq_q
  ));

`ifdef FORMAL
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb if (first) assume (!rst_n);

  assume property (@(posedge clk) disable iff (!rst_n) env_push_stable);
  assume property (@(posedge clk) disable iff (!rst_n) env_push_order);
`else
  assert property (@(posedge clk) disable iff (!rst_n) env_push_stable);
  assert property (@(posedge clk) disable iff (!rst_n) env_push_order);
`endif

endmodule

bind uaru_reclaim_queue uaru_reclaim_queue_sva #(
    .Depth(Depth)
) u_uaru_reclaim_queue_sva (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .engine_reclaim_push_valid (engine_reclaim_push_valid),
    .reclaim_engine_push_ready (reclaim_engine_push_ready),
    .push_entry                (push_entry),
    .engine_reclaim_push_seq   (engine_reclaim_push_seq),
    .fabric_reclaim_retired_seq(fabric_reclaim_retired_seq),
    .reclaim_alloc_free_valid  (reclaim_alloc_free_valid),
    .alloc_reclaim_free_ready  (alloc_reclaim_free_ready),
    .reclaim_alloc_free_bank   (reclaim_alloc_free_bank),
    .reclaim_alloc_free_addr   (reclaim_alloc_free_addr),
    .reclaim_alloc_free_order  (reclaim_alloc_free_order),
    .reclaim_engine_not_empty  (reclaim_engine_not_empty),
    .head_seq                  (head_entry.seq),
    .empty                     (empty),
    .count                     (count)
);
