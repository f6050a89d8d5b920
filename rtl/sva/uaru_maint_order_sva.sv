// Ordering, progress and min_seq assertions for the maintenance queue.
/* verilator lint_off SYNCASYNCNET */
module uaru_maint_order_sva
  import uaru_pkg::*;
#(
    localparam int unsigned ShadowDepth = 8,
    localparam int unsigned ShadowW     = $clog2(ShadowDepth + 1),
    localparam int unsigned StageW      = $clog2(StageRetire + 1)
) (
    // A checker watches only some fields of the buses it is given
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                           clk,
    input logic                           rst_n,
    input logic        [NumRequester-1:0] req_fabric_valid,
    input maint_req_t                     req_fabric_req           [NumRequester],
    input logic        [NumRequester-1:0] fabric_req_ready,
    input logic        [  BubbleSeqW-1:0] fabric_req_retired_seq,
    input maint_head_t                    fabric_ram_head,
    input slot_t                          intake_fabric_slot_s1,
    input slot_t                          output_fabric_slot_retire,
    input logic                           head_performed,
    input logic        [  BubbleSeqW-1:0] done_seq,
    input logic        [             2:0] queue_count,
    input logic                           head_valid
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // POSTED ACCESSES
  // ---------------------------------------------------------------------------
  logic                     posted;
  maint_req_t               post_req;
  maint_req_t               shadow_q       [ShadowDepth];
  logic       [ShadowW-1:0] shadow_count_q;

  always_comb begin
    posted   = 1'b0;
    post_req = '0;
    for (int r = 0; r < NumRequester; r++) begin
      if (req_fabric_valid[r] && fabric_req_ready[r]) begin
        posted   = 1'b1;
        post_req = req_fabric_req[r];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_count_q <= '0;
    end else if (posted || head_performed) begin
      shadow_count_q <= shadow_count_q + ShadowW'(posted) - ShadowW'(head_performed);
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ShadowDepth; e++) begin
      if (head_performed) shadow_q[e] <= (e + 1 < ShadowDepth) ? shadow_q[e+1] : '0;
      if (posted && (32'(shadow_count_q) - 32'(head_performed) == 32'(e))) shadow_q[e] <= post_req;
    end
  end

  // ---------------------------------------------------------------------------
  // PIPELINE RECONSTRUCTION
  // ---------------------------------------------------------------------------
  // The pipeline never stalls, so the slot at stage s is the stage-1 slot of
  // s - 1 cycles ago.
  slot_t stage_slot[1:StageRetire];
  logic [StageRetire:2] stage_known_q;

  assign stage_slot[1] = intake_fabric_slot_s1;

  for (genvar s = 2; s <= StageRetire; s++) begin : g_stage
    logic known_before;

    if (s == 2) begin : g_second
      assign known_before = 1'b1;
    end else begin : g_deeper
      assign known_before = stage_known_q[s-1];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) stage_known_q[s] <= 1'b0;
      else stage_known_q[s] <= known_before;
    end

    always_ff @(posedge clk) begin
      stage_slot[s] <= stage_slot[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // PREVIOUS PERFORMING BUBBLE
  // ---------------------------------------------------------------------------
  // It is forgotten once it retires, because every bubble still in flight is
  // then newer and its number may be 2**15 or more behind later ones.
  logic                  last_live_q;
  logic [BubbleSeqW-1:0] last_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_live_q <= 1'b0;
      last_seq_q  <= '0;
    end else if (head_performed) begin
      last_live_q <= 1'b1;
      last_seq_q  <= done_seq;
    end else if (slot_is_bubble(
            output_fabric_slot_retire
        ) && (output_fabric_slot_retire.seq == last_seq_q)) begin
      last_live_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // FIRST BUBBLE BEHIND THE HEAD
  // ---------------------------------------------------------------------------
  // The bound is the deepest access stage of any memory rather than the
  // head's own stage, because unit testbenches place memories at other stages.
  function automatic int unsigned deepest_stage();
    int unsigned deepest;
    deepest = 1;
    for (int m = 0; m < (1 << MemIdW); m++) begin
      if (mem_stage(mem_id_e'(m)) > deepest) deepest = mem_stage(mem_id_e'(m));
    end
    return deepest;
  endfunction

  localparam int unsigned DeepestStage = deepest_stage();

  logic              head_waiting;
  logic              armed_q;
  logic [StageW-1:0] arm_age_q;

  assign head_waiting = fabric_ram_head.valid && !head_performed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q   <= 1'b0;
      arm_age_q <= '0;
    end else if (!head_waiting) begin
      armed_q   <= 1'b0;
      arm_age_q <= '0;
    end else if (armed_q) begin
      arm_age_q <= arm_age_q + 1'b1;
    end else if (slot_is_bubble(intake_fabric_slot_s1)) begin
      armed_q   <= 1'b1;
      arm_age_q <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // ORDER
  // ---------------------------------------------------------------------------
  a_seq_order :
  assert property (head_performed && last_live_q |-> seq_ge(done_seq, last_seq_q));

  a_seq_min :
  assert property (head_performed |-> seq_ge(done_seq, fabric_ram_head.min_seq));

  a_post_order :
  assert property (head_performed |->
                   (shadow_count_q != '0) && (fabric_ram_head.req == shadow_q[0]));

  // The head register counts while it is hidden from the memories after a counter read
  a_none_lost :
  assert property (32'(shadow_count_q) == 32'(queue_count) + 32'(head_valid));

  // ---------------------------------------------------------------------------
  // PROGRESS
  // ---------------------------------------------------------------------------
  // An access is reported, and the head popped, one cycle after it is made
  a_live_barrier :
  assert property (head_waiting && (fabric_ram_head.req.mem == MEM_BARRIER) && slot_is_bubble(
      intake_fabric_slot_s1
  ) |=> head_performed);

  a_live_bound :
  assert property (head_waiting && armed_q |-> 32'(arm_age_q) + 2 <= DeepestStage);

  // ---------------------------------------------------------------------------
  // MIN_SEQ WINDOW
  // ---------------------------------------------------------------------------
  for (genvar s = 1; s <= StageRetire; s++) begin : g_window
    logic known;

    if (s == 1) begin : g_first
      assign known = 1'b1;
    end else begin : g_later
      assign known = stage_known_q[s];
    end

    a_min_seq_window :
    assert property (known && slot_is_bubble(
        stage_slot[s]
    ) && !(last_live_q && !seq_ge(
        stage_slot[s].seq, last_seq_q
    )) |-> seq_ge(
        stage_slot[s].seq, fabric_ram_head.min_seq
    ));
  end

  // The retire tap must be the stage-1 slot delayed to StageRetire
  a_retire_tap :
  assert property (stage_known_q[StageRetire] |-> (slot_is_bubble(
      output_fabric_slot_retire
  ) == slot_is_bubble(
      stage_slot[StageRetire]
  )) && (!slot_is_bubble(
      output_fabric_slot_retire
  ) || (output_fabric_slot_retire.seq == stage_slot[StageRetire].seq)));

endmodule

bind uaru_maint_arbiter uaru_maint_order_sva u_uaru_maint_order_sva (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .req_fabric_valid         (req_fabric_valid),
    .req_fabric_req           (req_fabric_req),
    .fabric_req_ready         (fabric_req_ready),
    .fabric_req_retired_seq   (fabric_req_retired_seq),
    .fabric_ram_head          (fabric_ram_head),
    .intake_fabric_slot_s1    (intake_fabric_slot_s1),
    .output_fabric_slot_retire(output_fabric_slot_retire),
    .head_performed           (head_performed),
    .done_seq                 (done_seq),
    .queue_count              (queue_count),
    .head_valid               (head_valid)
);
