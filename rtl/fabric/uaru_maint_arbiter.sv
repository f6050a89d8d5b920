// Ordered queue of maintenance accesses shared by every table memory.
module uaru_maint_arbiter
  import uaru_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // requesters
    input  logic        [NumRequester-1:0] req_fabric_valid,
    input  maint_req_t                     req_fabric_req           [NumRequester],
    output logic        [NumRequester-1:0] fabric_req_ready,
    output maint_perf_t                    fabric_req_perf,
    output maint_rsp_t                     fabric_req_rsp,
    output logic        [  BubbleSeqW-1:0] fabric_req_retired_seq,
    output logic                           fabric_intake_queue_busy,
    // memories
    output maint_head_t                    fabric_ram_head,
    input  maint_done_t                    ram_fabric_done,
    input  maint_rsp_t                     ram_fabric_rsp,
    // pipeline taps
    input  slot_t                          intake_fabric_slot_s1,
    input  slot_t                          output_fabric_slot_retire
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned CounterRspAfterDone = 6;  // counter bank, done to response
  localparam int unsigned RamRspAfterHead = 3;  // any other memory, head up to response at the least
  localparam int unsigned RspHoldCycles = CounterRspAfterDone - RamRspAfterHead;
  localparam int unsigned RspHoldW = $clog2(RspHoldCycles + 1);

  // INJECT HOLD
  // From the post of an inject's raw read until the post of its write only the
  // inject is granted. A long-prefix repair is started by keys, so neither the
  // one-command rule nor the scrubber's hold-off keeps it out of that window.
  logic                    inject_open_q;
  logic [NumRequester-1:0] req_eligible;

  always_comb begin
    req_eligible = req_fabric_valid;
    if (inject_open_q) begin
      req_eligible = '0;
      req_eligible[REQ_INJECT] = req_fabric_valid[REQ_INJECT];
    end
  end

  // POSTING
  // Fixed priority, lowest requester index first
  logic       [NumRequester-1:0] grant;
  logic                          post_valid;
  maint_req_t                    post_req;
  logic                          queue_full;
  logic                          queue_empty;

  always_comb begin
    grant = '0;
    post_req = '0;
    for (int unsigned i = 0; i < NumRequester; i++) begin
      if (req_eligible[i] && (grant == '0)) begin
        grant[i] = 1'b1;
        post_req = req_fabric_req[i];
      end
    end
  end

  assign post_valid = (grant != '0) && !queue_full;
  assign fabric_req_ready = queue_full ? '0 : grant;

  logic inject_read_post;
  logic inject_write_post;

  assign inject_read_post  = post_valid && (post_req.requester == REQ_INJECT) && !post_req.write;
  assign inject_write_post = post_valid && (post_req.requester == REQ_INJECT) && post_req.write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_open_q <= 1'b0;
    end else if (inject_read_post || inject_write_post) begin
      inject_open_q <= inject_read_post;
    end
  end

  // HEAD PERFORMED
  logic                        head_valid;
  maint_req_t                  head_req;
  logic       [BubbleSeqW-1:0] min_seq;
  logic                        barrier_hit;
  logic                        barrier_done;
  logic       [BubbleSeqW-1:0] barrier_seq;
  logic       [   KeyNumW-1:0] barrier_key_num;
  logic                        head_performed;
  logic       [BubbleSeqW-1:0] done_seq;
  logic       [   KeyNumW-1:0] done_key_num;

  // A barrier is performed here by the first eligible bubble at stage 1. Like
  // a memory's done, it is registered and the next cycle is masked, because
  // the head stays up until the registered done pops it.
  assign barrier_hit = head_valid && (head_req.mem == MEM_BARRIER) && slot_is_bubble(
      intake_fabric_slot_s1
  ) && seq_ge(
      intake_fabric_slot_s1.seq, min_seq
  ) && !barrier_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      barrier_done <= 1'b0;
    end else if (barrier_hit || barrier_done) begin
      barrier_done <= barrier_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (barrier_hit) begin
      barrier_seq     <= intake_fabric_slot_s1.seq;
      barrier_key_num <= intake_fabric_slot_s1.key_num;
    end
  end

  // Every done seen here is a flop output, one cycle after the access
  assign head_performed = ram_fabric_done.valid || barrier_done;
  assign done_seq = barrier_done ? barrier_seq : ram_fabric_done.seq;
  assign done_key_num = barrier_done ? barrier_key_num : ram_fabric_done.key_num;

  // QUEUE
  logic                         head_free;
  logic                         head_load;
  logic                         queue_push;
  logic                         queue_pop;
  maint_req_t                   queue_head;
  logic       [QueueCountW-1:0] queue_count;

  // An access posted to an empty queue goes straight to the head register
  assign head_free  = !head_valid || head_performed;
  assign queue_push = post_valid && !(head_free && queue_empty);
  assign queue_pop  = head_free && !queue_empty;
  assign head_load  = head_free && (post_valid || !queue_empty);

  uaru_fifo #(
      .Depth (QueueDepth),
      .data_t(maint_req_t)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (queue_push),
      .push_data(post_req),
      .pop      (queue_pop),
      .pop_data (queue_head),
      .full     (queue_full),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  // HEAD REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (head_load || head_performed) begin
      head_valid <= head_load;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) head_req <= queue_empty ? post_req : queue_head;
  end

  // min_seq takes the performing bubble in the pop cycle, before the next head
  // is up. The next access may use that bubble, never an older one. Otherwise
  // min_seq follows the retired bubble, which every bubble still at a memory
  // stage is newer than, so the 16-bit compare never wraps.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_seq <= '0;
    end else if (head_performed) begin
      min_seq <= done_seq;
    end else if (seq_ge(fabric_req_retired_seq, min_seq)) begin
      min_seq <= fabric_req_retired_seq;
    end
  end

  // RESPONSE SPACING
  // The read responses of all memories are merged by OR. A counter bank answers
  // six cycles after its done and every other memory at least three cycles after
  // it first sees a head, so after a counter read the head of a read of another
  // memory is kept hidden for three cycles. Counter reads and writes go on, so
  // back-to-back counter scrub words keep their pace.
  logic                counter_read_done;
  logic                head_rsp_read;
  logic                head_hidden;
  logic [RspHoldW-1:0] rsp_hold_q;

  assign counter_read_done = ram_fabric_done.valid && mem_is_counter(
      head_req.mem
  ) && !head_req.write;
  assign head_rsp_read = !head_req.write && !mem_is_counter(
      head_req.mem
  ) && (head_req.mem != MEM_BARRIER);
  assign head_hidden = (rsp_hold_q != '0) && head_rsp_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_hold_q <= '0;
    end else if (counter_read_done || (rsp_hold_q != '0)) begin
      rsp_hold_q <= counter_read_done ? RspHoldW'(RspHoldCycles) : rsp_hold_q - 1'b1;
    end
  end

  assign fabric_ram_head.valid = head_valid && !head_hidden;
  assign fabric_ram_head.min_seq = min_seq;
  assign fabric_ram_head.req = head_req;

  // SCRUB ACCESSES
  // A waiting scrub access takes idle cycles only, so it must not make the
  // intake insert bubbles. The count covers the head and the queue.
  logic [QueueCountW:0] scrub_held_q;
  logic                 scrub_post;
  logic                 scrub_pop;

  assign scrub_post = post_valid && (post_req.requester == REQ_SCRUB);
  assign scrub_pop  = head_performed && (head_req.requester == REQ_SCRUB);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_held_q <= '0;
    end else if (scrub_post != scrub_pop) begin
      scrub_held_q <= scrub_post ? scrub_held_q + 1'b1 : scrub_held_q - 1'b1;
    end
  end

  assign fabric_intake_queue_busy = ((QueueCountW + 1)'(head_valid) + (QueueCountW + 1)'(queue_count)) >
      scrub_held_q;

  // PERFORMED ACCESS REPORT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fabric_req_perf <= '0;
    end else if (head_performed || fabric_req_perf.valid) begin
      fabric_req_perf <= '0;
      if (head_performed) begin
        fabric_req_perf.valid     <= 1'b1;
        fabric_req_perf.requester <= head_req.requester;
        fabric_req_perf.write     <= head_req.write;
        fabric_req_perf.commit    <= head_req.commit;
        fabric_req_perf.seq       <= done_seq;
        fabric_req_perf.key_num   <= done_key_num;
      end
    end
  end

  // Responses come from registers in the memories behind a short correction
  assign fabric_req_rsp = ram_fabric_rsp;

  // RETIRED BUBBLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fabric_req_retired_seq <= '0;
    end else if (slot_is_bubble(output_fabric_slot_retire)) begin
      fabric_req_retired_seq <= output_fabric_slot_retire.seq;
    end
  end

endmodule
