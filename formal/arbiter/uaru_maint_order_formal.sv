// Formal harness for the ordered maintenance queue with abstract memories and slots.
module uaru_maint_order_formal
  import uaru_pkg::*;
#(
    parameter  int unsigned RetireStage = 8,
    localparam int unsigned NumMem      = 3,
    localparam int unsigned StageW      = $clog2(RetireStage + 1),
    localparam int unsigned NumPoster   = 2,
    localparam int unsigned TagW        = 3,
    localparam int unsigned ShadowDepth = 8,
    localparam int unsigned ShadowW     = $clog2(ShadowDepth + 1)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 env_slot_valid,
    input logic                 env_slot_key,
    input logic [   StageW-1:0] env_stage       [   NumMem],
    input logic [NumPoster-1:0] env_offer,
    input logic [          1:0] env_offer_choice[NumPoster],
    input logic [NumPoster-1:0] env_offer_write
);

  localparam mem_id_e MemIds[NumMem] = '{MEM_TRIE_L1, MEM_ROUTE_RESULT, MEM_NEXT_HOP};
  localparam int unsigned QueueDepth = 4;  // as in the arbiter

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  // The harness alone may use an initial value, to start the trace in reset
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // ---------------------------------------------------------------------------
  // MEMORY STAGES
  // ---------------------------------------------------------------------------
  // Each memory picks its access stage during reset and keeps it. The stage
  // is at least two before the retire stage, as in the design, because a
  // memory reports its access one cycle later. It is at least 3, as every
  // memory of the design is, because the memory decides one stage ahead from
  // a head copy one cycle behind the arbiter.
  logic [NumMem-1:0][StageW-1:0] mem_stage_q;
  logic                          stages_legal;

  for (genvar m = 0; m < NumMem; m++) begin : g_stage
    always_ff @(posedge clk) begin
      if (!rst_n) mem_stage_q[m] <= env_stage[m];
    end
  end

  always_comb begin
    stages_legal = 1'b1;
    for (int m = 0; m < NumMem; m++) begin
      if ((mem_stage_q[m] < StageW'(3)) || (mem_stage_q[m] + 2 > StageW'(RetireStage)))
        stages_legal = 1'b0;
      for (int n = 0; n < m; n++) begin
        if (mem_stage_q[m] == mem_stage_q[n]) stages_legal = 1'b0;
      end
    end
  end

  always_comb begin
    if (started_q) assume (stages_legal);
  end

  function automatic logic [StageW-1:0] stage_of(input mem_id_e mem);
    logic [StageW-1:0] stage;
    stage = StageW'(1);  // barrier
    for (int m = 0; m < NumMem; m++) begin
      if (mem == MemIds[m]) stage = mem_stage_q[m];
    end
    return stage;
  endfunction

  // ---------------------------------------------------------------------------
  // SLOT PIPELINE
  // ---------------------------------------------------------------------------
  // Stage 1 takes whatever the environment offers, and bubbles are numbered
  // the way the key intake numbers them.
  slot_t [ RetireStage:1] slot_q;
  logic  [BubbleSeqW-1:0] next_seq_q;
  logic  [   KeyNumW-1:0] key_count_q;
  logic                   bubble_s0;

  assign bubble_s0 = env_slot_valid && !env_slot_key;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq_q  <= BubbleSeqW'(1);
      key_count_q <= '0;
    end else begin
      if (bubble_s0) next_seq_q <= next_seq_q + 1'b1;
      if (env_slot_valid && env_slot_key) key_count_q <= key_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 1; s <= RetireStage; s++) begin
        slot_q[s] <= '{valid: 1'b0, key: 1'b0, seq: BubbleSeqW'(1), key_num: '0};
      end
    end else begin
      slot_q[1] <= '{
          valid: env_slot_valid,
          key: env_slot_key,
          seq: next_seq_q,
          key_num: key_count_q
      };
      for (int s = 2; s <= RetireStage; s++) slot_q[s] <= slot_q[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // REQUESTERS
  // ---------------------------------------------------------------------------
  // Requests carry the poster in the requester field and a running count in
  // the low address bits, so every outstanding access has its own tag.
  logic       [NumRequester-1:0] req_fabric_valid;
  maint_req_t                    req_fabric_req   [NumRequester];
  logic       [NumRequester-1:0] fabric_req_ready;
  logic       [   NumPoster-1:0] offer_valid_q;
  logic       [             1:0] offer_choice_q   [   NumPoster];
  logic       [   NumPoster-1:0] offer_write_q;
  logic       [        TagW-1:0] offer_count_q    [   NumPoster];

  function automatic mem_id_e pick_mem(input logic [1:0] choice);
    return (choice < 2'(NumMem)) ? MemIds[choice] : MEM_BARRIER;
  endfunction

  for (genvar p = 0; p < NumPoster; p++) begin : g_poster
    logic taken;

    assign taken = offer_valid_q[p] && fabric_req_ready[p];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        offer_valid_q[p] <= 1'b0;
        offer_count_q[p] <= '0;
      end else begin
        if (!offer_valid_q[p] || taken) offer_valid_q[p] <= env_offer[p];
        if (taken) offer_count_q[p] <= offer_count_q[p] + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!offer_valid_q[p] || taken) begin
        offer_choice_q[p] <= env_offer_choice[p];
        offer_write_q[p]  <= env_offer_write[p];
      end
    end
  end

  always_comb begin
    req_fabric_valid = '0;
    for (int r = 0; r < NumRequester; r++) req_fabric_req[r] = '0;
    for (int p = 0; p < NumPoster; p++) begin
      req_fabric_valid[p] = offer_valid_q[p];
      req_fabric_req[p].requester = requester_e'(p);
      req_fabric_req[p].mem = pick_mem(offer_choice_q[p]);
      req_fabric_req[p].addr = MaintAddrW'(offer_count_q[p]);
      req_fabric_req[p].write = offer_write_q[p];
    end
  end

  // ---------------------------------------------------------------------------
  // ARBITER AND MEMORIES
  // ---------------------------------------------------------------------------
  maint_perf_t                  fabric_req_perf;
  maint_rsp_t                   fabric_req_rsp;
  logic        [BubbleSeqW-1:0] fabric_req_retired_seq;
  logic                         fabric_intake_queue_busy;
  maint_head_t                  fabric_ram_head;
  maint_done_t                  ram_fabric_done;
  maint_rsp_t                   ram_fabric_rsp;
  maint_done_t                  mem_done                 [NumMem];
  maint_rsp_t                   mem_rsp                  [NumMem];

  uaru_maint_arbiter u_arbiter (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .req_fabric_valid         (req_fabric_valid),
      .req_fabric_req           (req_fabric_req),
      .fabric_req_ready         (fabric_req_ready),
      .fabric_req_perf          (fabric_req_perf),
      .fabric_req_rsp           (fabric_req_rsp),
      .fabric_req_retired_seq   (fabric_req_retired_seq),
      .fabric_intake_queue_busy (fabric_intake_queue_busy),
      .fabric_ram_head          (fabric_ram_head),
      .ram_fabric_done          (ram_fabric_done),
      .ram_fabric_rsp           (ram_fabric_rsp),
      .intake_fabric_slot_s1    (slot_q[1]),
      .output_fabric_slot_retire(slot_q[RetireStage])
  );

  // One head copy for the memories, as a unit has
  maint_head_t unit_ram_head;

  uaru_head_copy u_head_copy (
      .clk             (clk),
      .rst_n           (rst_n),
      .fabric_unit_head(fabric_ram_head),
      .unit_ram_head   (unit_ram_head)
  );

  for (genvar m = 0; m < NumMem; m++) begin : g_mem
    slot_t            slot_before_stage;
    logic       [7:0] lookup_data;
    logic             lookup_err;
    ecc_event_t       ecc;

    always_comb begin
      slot_before_stage = '0;
      for (int s = 2; s < RetireStage; s++) begin
        if (mem_stage_q[m] == StageW'(s)) slot_before_stage = slot_q[s-1];
      end
    end

    uaru_ecc_ram #(
        .MemId(MemIds[m]),
        .Depth(2),
        .DataW(8)
    ) u_ram (
        .clk                 (clk),
        .rst_n               (rst_n),
        .slot_sm1            (slot_before_stage),
        .lookup_ram_rd_en_sm1(1'b0),
        .lookup_ram_addr_sm1 ('0),
        .ram_lookup_data_s2  (lookup_data),
        .ram_lookup_err_s2   (lookup_err),
        .fabric_ram_head     (unit_ram_head),
        .ram_fabric_done     (mem_done[m]),
        .ram_fabric_rsp      (mem_rsp[m]),
        .fabric_ram_init     ('0),
        .ram_fabric_ecc      (ecc)
    );
  end

  always_comb begin
    ram_fabric_done = '0;
    ram_fabric_rsp  = '0;
    for (int m = 0; m < NumMem; m++) begin
      ram_fabric_done = ram_fabric_done | mem_done[m];
      ram_fabric_rsp  = ram_fabric_rsp | mem_rsp[m];
    end
  end

  // ---------------------------------------------------------------------------
  // REFERENCE STATE
  // ---------------------------------------------------------------------------
  typedef struct packed {
    requester_e      requester;
    logic [1:0]      choice;
    logic [TagW-1:0] tag;
  } shadow_t;

  function automatic logic entry_is(input shadow_t entry, input maint_req_t req);
    return (req.requester == entry.requester) && (req.mem == pick_mem(entry.choice)) &&
        (req.addr[TagW-1:0] == entry.tag);
  endfunction

  logic                      performed;
  logic                      posted;
  shadow_t                   post_entry;
  logic    [ BubbleSeqW-1:0] done_seq;
  shadow_t [ShadowDepth-1:0] shadow_q;
  logic    [    ShadowW-1:0] shadow_count_q;
  logic                      last_live_q;
  logic    [ BubbleSeqW-1:0] last_seq_q;
  logic                      armed_q;
  logic    [     StageW-1:0] arm_age_q;
  logic    [     StageW-1:0] head_stage;
  logic                      head_waiting;
  logic    [ BubbleSeqW-1:0] retire_seq;
  slot_t                     arm_slot;
  logic                      last_in_flight;

  assign performed = u_arbiter.head_performed;
  assign done_seq = u_arbiter.done_seq;
  assign head_stage = stage_of(fabric_ram_head.req.mem);
  assign head_waiting = fabric_ram_head.valid && !performed;

  always_comb begin
    posted = 1'b0;
    post_entry = '0;
    for (int p = 0; p < NumPoster; p++) begin
      if (offer_valid_q[p] && fabric_req_ready[p]) begin
        posted = 1'b1;
        post_entry = '{
            requester: requester_e'(p),
            choice: offer_choice_q[p],
            tag: offer_count_q[p]
        };
      end
    end
  end

  // Posting order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_count_q <= '0;
    end else begin
      shadow_count_q <= shadow_count_q + ShadowW'(posted) - ShadowW'(performed);
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ShadowDepth; e++) begin
      if (performed) shadow_q[e] <= (e + 1 < ShadowDepth) ? shadow_q[e+1] : '0;
      if (posted && (32'(shadow_count_q) - 32'(performed) == 32'(e))) shadow_q[e] <= post_entry;
    end
  end

  // Previous performing bubble, forgotten once it retires
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_live_q <= 1'b0;
      last_seq_q  <= '0;
    end else if (performed) begin
      last_live_q <= 1'b1;
      last_seq_q  <= done_seq;
    end else if (slot_is_bubble(
            slot_q[RetireStage]
        ) && (slot_q[RetireStage].seq == last_seq_q)) begin
      last_live_q <= 1'b0;
    end
  end

  // First bubble that entered stage 1 while the current head waited
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q   <= 1'b0;
      arm_age_q <= '0;
    end else if (!head_waiting) begin
      armed_q   <= 1'b0;
      arm_age_q <= '0;
    end else if (armed_q) begin
      arm_age_q <= arm_age_q + 1'b1;
    end else if (slot_is_bubble(slot_q[1])) begin
      armed_q   <= 1'b1;
      arm_age_q <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // Performed bubbles never go back in age
  always_comb begin
    if (rst_n) a_seq_order : assert (!(performed && last_live_q) || seq_ge(done_seq, last_seq_q));
  end

  always_comb begin
    if (rst_n) a_seq_min : assert (!performed || seq_ge(done_seq, fabric_ram_head.min_seq));
  end

  // Performed in posting order, once each
  always_comb begin
    if (rst_n)
      a_post_order :
      assert (!performed || ((shadow_count_q != '0) && entry_is(shadow_q[0], fabric_ram_head.req)));
  end

  always_comb begin
    if (rst_n)
      a_none_lost :
      assert ((32'(shadow_count_q) == 32'(u_arbiter.queue_count) + 32'(u_arbiter.head_valid)));
  end

  // The first bubble to enter after the head arrived performs it at the latest
  // A memory or barrier reports its access in the next cycle, when the head
  // is popped.
  logic expect_pop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) expect_pop_q <= 1'b0;
    else expect_pop_q <= head_waiting && slot_is_bubble(slot_q[1]) && (head_stage == StageW'(1));
  end

  always_comb begin
    if (rst_n) a_live_stage1 : assert (!expect_pop_q || performed);
  end

  always_comb begin
    if (rst_n)
      a_live_later : assert (!(head_waiting && armed_q) || (32'(arm_age_q) + 2 <= 32'(head_stage)));
  end

  // No bubble that may still perform an access is older than min_seq
  for (genvar s = 1; s <= RetireStage; s++) begin : g_window
    always_comb begin
      if (rst_n)
        a_min_seq_window :
        assert (!slot_is_bubble(
            slot_q[s]
        ) || (last_live_q && !seq_ge(
            slot_q[s].seq, last_seq_q
        )) || seq_ge(
            slot_q[s].seq, fabric_ram_head.min_seq
        ));
    end
  end

  // ---------------------------------------------------------------------------
  // INDUCTION INVARIANTS
  // ---------------------------------------------------------------------------
  // These make the properties above provable by k-induction at a small depth.
  // Bubble numbers run down the pipeline without gaps, and the newest
  // retired bubble is the one just below the last stage.
  always_comb begin
    if (rst_n)
      h_seq_next : assert ((next_seq_q == slot_q[1].seq + BubbleSeqW'(slot_is_bubble(slot_q[1]))));
  end

  for (genvar s = 1; s < RetireStage; s++) begin : g_chain
    always_comb begin
      if (rst_n)
        h_seq_chain :
        assert ((slot_q[s].seq == slot_q[s+1].seq + BubbleSeqW'(slot_is_bubble(slot_q[s+1]))));
    end
  end

  assign retire_seq = slot_q[RetireStage].seq - 1'b1;

  always_comb begin
    if (rst_n) h_retired : assert ((fabric_req_retired_seq == retire_seq));
  end

  always_comb begin
    last_in_flight = 1'b0;
    for (int s = 2; s <= RetireStage; s++) begin
      if (slot_is_bubble(slot_q[s]) && (slot_q[s].seq == last_seq_q)) last_in_flight = 1'b1;
    end
  end

  always_comb begin
    if (rst_n) h_last_live : assert (!last_live_q || last_in_flight);
  end

  always_comb begin
    if (rst_n) h_min_live : assert (!last_live_q || (fabric_ram_head.min_seq == last_seq_q));
  end

  always_comb begin
    if (rst_n)
      h_min_retired :
      assert (last_live_q || (fabric_ram_head.min_seq == fabric_req_retired_seq) || (fabric_ram_head.min_seq == fabric_req_retired_seq - 1'b1));
  end

  always_comb begin
    arm_slot = '0;
    for (int s = 2; s <= RetireStage; s++) begin
      if (32'(arm_age_q) + 2 == 32'(s)) arm_slot = slot_q[s];
    end
  end

  always_comb begin
    if (rst_n)
      h_arm :
      assert (!armed_q || (slot_is_bubble(
          arm_slot
      ) && seq_ge(
          arm_slot.seq, fabric_ram_head.min_seq
      )));
  end

  // A reported access belongs to the head, and its bubble is one stage past
  // the memory. Every memory drives zero on its done bus otherwise, because
  // the buses are collected by OR.
  for (genvar m = 0; m < NumMem; m++) begin : g_done
    slot_t slot_after;

    always_comb begin
      slot_after = '0;
      for (int s = 2; s <= RetireStage; s++) begin
        if (mem_stage_q[m] + 1 == StageW'(s)) slot_after = slot_q[s];
      end
    end

    always_comb begin
      if (rst_n) h_done_zero : assert (mem_done[m].valid || (mem_done[m] == '0));
    end

    always_comb begin
      if (rst_n)
        h_done_head :
        assert (!mem_done[m].valid || (fabric_ram_head.valid &&
                (fabric_ram_head.req.mem == MemIds[m]) && slot_is_bubble(
            slot_after
        ) && (slot_after.seq == mem_done[m].seq)));
    end
  end

  always_comb begin
    if (rst_n)
      h_barrier_head :
      assert (!u_arbiter.barrier_done || (fabric_ram_head.valid &&
              (fabric_ram_head.req.mem == MEM_BARRIER) && slot_is_bubble(
          slot_q[2]
      ) && (slot_q[2].seq == u_arbiter.barrier_seq)));
  end

  // The queue holds the shadow entries behind the head in the same order
  maint_req_t [QueueDepth-1:0] queue_entry;
  logic       [QueueDepth-1:0] queue_match;
  logic       [           1:0] queue_read_ptr;
  logic       [           1:0] queue_write_ptr;

  assign queue_read_ptr  = u_arbiter.u_queue.read_ptr;
  assign queue_write_ptr = u_arbiter.u_queue.write_ptr;

  for (genvar e = 0; e < QueueDepth; e++) begin : g_queue
    assign queue_entry[e] = u_arbiter.u_queue.entries[e];
  end

  always_comb begin
    for (int j = 0; j < QueueDepth; j++) begin
      queue_match[j] = (32'(u_arbiter.queue_count) <= 32'(j)) ||
          entry_is(shadow_q[j+1], queue_entry[2'(queue_read_ptr+2'(j))]);
    end
  end

  always_comb begin
    if (rst_n)
      h_head_shadow :
      assert (!fabric_ram_head.valid || ((shadow_count_q != '0) && entry_is(
          shadow_q[0], fabric_ram_head.req
      )));
  end

  always_comb begin
    if (rst_n) h_queue_shadow : assert ((queue_match == '1));
  end

  always_comb begin
    if (rst_n)
      h_queue_ptr : assert ((queue_write_ptr == queue_read_ptr + 2'(u_arbiter.queue_count)));
  end

  always_comb begin
    if (rst_n) h_queue_bound : assert ((32'(u_arbiter.queue_count) <= QueueDepth));
  end

  always_comb begin
    if (rst_n) h_queue_head : assert ((u_arbiter.queue_count == '0) || fabric_ram_head.valid);
  end

  // ---------------------------------------------------------------------------
  // COVER
  // ---------------------------------------------------------------------------
  c_queue_full :
  cover property (@(posedge clk) rst_n && u_arbiter.queue_full && fabric_ram_head.valid);

  c_barrier :
  cover property (@(posedge clk) rst_n && u_arbiter.barrier_done);

  c_same_bubble :
  cover property (@(posedge clk) rst_n && performed && last_live_q && (done_seq == last_seq_q));

  c_late_bubble :
  cover property (@(posedge clk) rst_n && head_waiting && armed_q &&
                  (32'(arm_age_q) + 3 == 32'(head_stage)));

  for (genvar m = 0; m < NumMem; m++) begin : g_cover_mem
    c_mem_done :
    cover property (@(posedge clk) rst_n && mem_done[m].valid && (mem_stage_q[m] > StageW'(2)));
  end

endmodule
