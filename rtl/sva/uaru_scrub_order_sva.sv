// Posting order of scrub write-backs and injects, seen at the maintenance arbiter.
/* verilator lint_off SYNCASYNCNET */
module uaru_scrub_order_sva
  import uaru_pkg::*;
#(
    parameter int unsigned QueueCountW = 3
) (
    // A checker watches only some fields of the buses it is given
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                         clk,
    input logic                         rst_n,
    input logic                         post_valid,
    input maint_req_t                   post_req,
    input logic                         head_valid,
    input logic       [QueueCountW-1:0] queue_count,
    input logic       [  QueueCountW:0] scrub_held_q,
    input logic                         fabric_intake_queue_busy
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic                     post_scrub;
  logic                     post_inject;
  logic                     post_other;
  logic                     scrub_open_q;
  logic                     scrub_other_q;
  mem_id_e                  scrub_mem_q;
  logic    [MaintAddrW-1:0] scrub_addr_q;
  logic                     inject_open_q;
  mem_id_e                  inject_mem_q;
  logic    [MaintAddrW-1:0] inject_addr_q;

  assign post_scrub  = post_valid && (post_req.requester == REQ_SCRUB);
  assign post_inject = post_valid && (post_req.requester == REQ_INJECT);
  assign post_other  = post_valid && (post_req.requester != REQ_SCRUB);

  // Last scrub read and whether anything else was posted after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_open_q  <= 1'b0;
      scrub_other_q <= 1'b0;
      scrub_mem_q   <= MEM_TRIE_L1;
      scrub_addr_q  <= '0;
    end else if (post_scrub && !post_req.write) begin
      scrub_open_q  <= 1'b1;
      scrub_other_q <= 1'b0;
      scrub_mem_q   <= post_req.mem;
      scrub_addr_q  <= post_req.addr;
    end else if (post_scrub) begin
      scrub_open_q <= 1'b0;
    end else if (post_other) begin
      scrub_other_q <= 1'b1;
    end
  end

  // Raw read of an inject until its write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_open_q <= 1'b0;
      inject_mem_q  <= MEM_TRIE_L1;
      inject_addr_q <= '0;
    end else if (post_inject && !post_req.write) begin
      inject_open_q <= 1'b1;
      inject_mem_q  <= post_req.mem;
      inject_addr_q <= post_req.addr;
    end else if (post_inject) begin
      inject_open_q <= 1'b0;
    end
  end

  // SCRUB WRITE-BACK
  // A write-back follows its own read with no other access posted between
  a_scrub_write_after_read :
  assert property (post_scrub && post_req.write |->
      scrub_open_q && !scrub_other_q && post_req.mem == scrub_mem_q && post_req.addr == scrub_addr_q);

  // INJECT
  // No other write is posted between an inject's read and its write, so the
  // flipped codeword never overwrites newer data.
  a_inject_no_write_between :
  assert property (inject_open_q && post_valid && post_req.write |-> post_req.requester == REQ_INJECT);
  a_inject_write_same_word :
  assert property (inject_open_q && post_inject |->
      post_req.write && post_req.mem == inject_mem_q && post_req.addr == inject_addr_q);

  // QUEUE BUSY
  a_scrub_held_bound :
  assert property (32'(scrub_held_q) <= 32'(head_valid) + 32'(queue_count));
  a_busy_without_scrub :
  assert property (scrub_held_q == '0 |-> fabric_intake_queue_busy == (head_valid || queue_count != '0));

endmodule

bind uaru_maint_arbiter uaru_scrub_order_sva #(
    .QueueCountW(QueueCountW)
) u_scrub_order_sva (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .post_valid              (post_valid),
    .post_req                (post_req),
    .head_valid              (head_valid),
    .queue_count             (queue_count),
    .scrub_held_q            (scrub_held_q),
    .fabric_intake_queue_busy(fabric_intake_queue_busy)
);
