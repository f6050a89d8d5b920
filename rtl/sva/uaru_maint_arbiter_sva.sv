// Assertions for the maintenance arbiter.
/* verilator lint_off SYNCASYNCNET */
module uaru_maint_arbiter_sva
  import uaru_pkg::*;
(
    // A checker watches only some fields of the buses it is given
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                           clk,
    input logic                           rst_n,
    input logic        [NumRequester-1:0] req_fabric_valid,
    input maint_req_t                     req_fabric_req       [NumRequester],
    input logic        [NumRequester-1:0] fabric_req_ready,
    input maint_head_t                    fabric_ram_head,
    input maint_done_t                    ram_fabric_done,
    input maint_rsp_t                     ram_fabric_rsp,
    input logic                           barrier_hit,
    input logic                           barrier_done,
    input slot_t                          intake_fabric_slot_s1,
    input logic                           head_performed,
    input logic        [  BubbleSeqW-1:0] done_seq,
    input logic                           post_valid,
    input logic        [             2:0] queue_count,
    input logic                           inject_open_q,
    input logic                           head_valid
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Checker state: last performed bubble and the running balance of accesses
  logic                         performed_any;
  logic        [BubbleSeqW-1:0] last_seq;
  int unsigned                  posted_total;
  int unsigned                  performed_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      performed_any   <= 1'b0;
      last_seq        <= '0;
      posted_total    <= 0;
      performed_total <= 0;
    end else begin
      // Forget the last bubble once min_seq has moved past it, which happens
      // only after it retired, so a long idle time cannot wrap the compare.
      if (head_performed) begin
        performed_any <= 1'b1;
        last_seq      <= done_seq;
      end else if (performed_any && (fabric_ram_head.min_seq != last_seq) && seq_ge(
              fabric_ram_head.min_seq, last_seq
          )) begin
        performed_any <= 1'b0;
      end
      posted_total    <= posted_total + 32'(post_valid);
      performed_total <= performed_total + 32'(head_performed);
    end
  end

  // PERFORM RULE
  assert property (@(posedge clk) disable iff (!rst_n)
    ram_fabric_done.valid |-> fabric_ram_head.valid);

  assert property (@(posedge clk) disable iff (!rst_n)
    ram_fabric_done.valid |-> fabric_ram_head.req.mem != MEM_BARRIER);

  assert property (@(posedge clk) disable iff (!rst_n) !(ram_fabric_done.valid && barrier_done));

  // A head is popped on the registered done, so two pops are never adjacent. The
  // popped head was up unchanged in the cycle of its access.
  assert property (@(posedge clk) disable iff (!rst_n) head_performed |-> $past(
      fabric_ram_head.valid
  ) && $stable(
      fabric_ram_head.req
  ));

  assert property (@(posedge clk) disable iff (!rst_n) head_performed |=> !head_performed);

  assert property (@(posedge clk) disable iff (!rst_n) barrier_hit |=> barrier_done && $past(
      fabric_ram_head.req.mem
  ) == MEM_BARRIER && done_seq == $past(
      intake_fabric_slot_s1.seq
  ));

  assert property (@(posedge clk) disable iff (!rst_n) barrier_done |-> !barrier_hit);

  assert property (@(posedge clk) disable iff (!rst_n) head_performed |-> seq_ge(
      done_seq, fabric_ram_head.min_seq
  ));

  assert property (@(posedge clk) disable iff (!rst_n) head_performed && performed_any |-> seq_ge(
      done_seq, last_seq
  ));

  // Each posted access is performed once: posted minus performed is what waits
  assert property (@(posedge clk) disable iff (!rst_n)
    posted_total - performed_total == 32'(queue_count) + 32'(head_valid));

  // The ACL version bits are no memory and are flipped at the intake
  assert property (@(posedge clk) disable iff (!rst_n) fabric_ram_head.valid |-> mem_is_built(
      fabric_ram_head.req.mem
  ) || fabric_ram_head.req.mem == MEM_BARRIER || fabric_ram_head.req.mem == MEM_ACL_VERSION);

  // REQUESTER HANDSHAKE
  // An offer that was not taken stays, unchanged, until it is
  for (genvar i = 0; i < NumRequester; i++) begin : gen_requester
    logic       offer_waiting;
    maint_req_t offer;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        offer_waiting <= 1'b0;
        offer         <= '0;
      end else begin
        offer_waiting <= req_fabric_valid[i] && !fabric_req_ready[i];
        offer         <= req_fabric_req[i];
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        offer_waiting |-> req_fabric_valid[i] && (req_fabric_req[i] == offer));

    assert property (@(posedge clk) disable iff (!rst_n)
        fabric_req_ready[i] |-> req_fabric_valid[i]);
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fabric_req_ready));

  // INJECT HOLD
  // Nothing but the inject is taken between its read and its write
  assert property (@(posedge clk) disable iff (!rst_n)
    inject_open_q |-> (fabric_req_ready & ~(NumRequester'(1) << REQ_INJECT)) == '0);

  // RESPONSE SPACING
  // Every performed read is answered on the merged bus exactly once, one cycle
  // after its done, or six for a counter bank, and no two answers are due in
  // one cycle.
  localparam int unsigned DueSlots = 6;
  localparam int unsigned DueSlotW = $clog2(DueSlots);

  logic    [DueSlots-1:0] due_q;
  mem_id_e                due_mem_q   [DueSlots];
  logic    [DueSlots-1:0] due_shifted;
  logic    [DueSlots-1:0] due_next;
  mem_id_e                due_mem_next[DueSlots];
  logic                   read_done;
  logic    [DueSlotW-1:0] due_slot;

  assign read_done = head_performed && !fabric_ram_head.req.write && (fabric_ram_head.req.mem !=
      MEM_BARRIER) && (fabric_ram_head.req.mem != MEM_ACL_VERSION);
  assign due_slot = mem_is_counter(fabric_ram_head.req.mem) ? DueSlotW'(DueSlots - 1) : '0;

  assign due_shifted = due_q >> 1;

  always_comb begin
    due_next = due_shifted;
    for (int unsigned slot = 0; slot < DueSlots; slot++) begin
      due_mem_next[slot] = (slot + 1 < DueSlots) ? due_mem_q[slot+1] : MEM_TRIE_L1;
    end
    if (read_done) begin
      due_next[due_slot] = 1'b1;
      due_mem_next[due_slot] = fabric_ram_head.req.mem;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q <= '0;
      for (int unsigned slot = 0; slot < DueSlots; slot++) due_mem_q[slot] <= MEM_TRIE_L1;
    end else begin
      due_q     <= due_next;
      due_mem_q <= due_mem_next;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) read_done |-> !due_shifted[due_slot]);

  assert property (@(posedge clk) disable iff (!rst_n) ram_fabric_rsp.valid == due_q[0]);

  assert property (@(posedge clk) disable iff (!rst_n) due_q[0] |-> ram_fabric_rsp.mem == due_mem_q[0]);

  // A head once shown to the memories stays shown until it is performed
  assert property (@(posedge clk) disable iff (!rst_n)
    fabric_ram_head.valid && !head_performed |=> fabric_ram_head.valid);

endmodule

bind uaru_maint_arbiter uaru_maint_arbiter_sva u_uaru_maint_arbiter_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .req_fabric_valid     (req_fabric_valid),
    .req_fabric_req       (req_fabric_req),
    .fabric_req_ready     (fabric_req_ready),
    .fabric_ram_head      (fabric_ram_head),
    .ram_fabric_done      (ram_fabric_done),
    .ram_fabric_rsp       (ram_fabric_rsp),
    .barrier_hit          (barrier_hit),
    .barrier_done         (barrier_done),
    .intake_fabric_slot_s1(intake_fabric_slot_s1),
    .head_performed       (head_performed),
    .done_seq             (done_seq),
    .post_valid           (post_valid),
    .queue_count          (queue_count),
    .inject_open_q        (inject_open_q),
    .head_valid           (head_valid)
);
