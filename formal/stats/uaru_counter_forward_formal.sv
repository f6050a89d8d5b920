// Formal harness for the counter read-modify-write pipeline and its forwarding.
module uaru_counter_forward_formal
  import uaru_pkg::*;
#(
    parameter  int unsigned Depth  = 2,
    parameter  int unsigned HalfW  = 1,
    localparam int unsigned IndexW = $clog2(Depth),
    localparam int unsigned WordW  = 4 * HalfW
) (
    input logic                     clk,
    input logic                     rst_n,
    input slot_t                    slot_s50,
    input logic                     increment_s50,
    input logic        [IndexW-1:0] index_s50,
    input logic        [ HalfW-1:0] bytes_s50,
    input maint_head_t              head,
    input logic        [IndexW-1:0] watch_index     // the one counter word followed
);

  localparam int unsigned RspDelay = 5;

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
  // INPUT RULES
  // ---------------------------------------------------------------------------
  // Increments come with key slots. Requests are counter reads, reads with
  // clear, scrub reads and encoded writes. Raw accesses and flips make a word
  // unknown on purpose and are left to simulation.
  logic [IndexW-1:0] watch_index_q;

  always_ff @(posedge clk) begin
    watch_index_q <= watch_index;
  end

  always_comb begin
    assume (!increment_s50 || (slot_s50.valid && slot_s50.key));
    assume (!head.req.raw && !head.req.flip);
    assume (head.req.addr < MaintAddrW'(Depth));
    if (started_q) assume (watch_index == watch_index_q);
  end

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  maint_done_t done;
  maint_rsp_t  rsp;
  ecc_event_t  ecc;

  uaru_counter_bank #(
      .MemId(MEM_NH_COUNTER),
      .Depth(Depth),
      .HalfW(HalfW)
  ) u_bank (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .stats_bank_slot_s50     (slot_s50),
      .stats_bank_increment_s50(increment_s50),
      .stats_bank_index_s50    (index_s50),
      .stats_bank_bytes_s50    (bytes_s50),
      .fabric_ram_head         (head),
      .fabric_ram_init         ('0),
      .bank_fabric_done        (done),
      .bank_fabric_rsp         (rsp),
      .bank_fabric_ecc         (ecc)
  );

  // ---------------------------------------------------------------------------
  // COUNT SHADOW
  // ---------------------------------------------------------------------------
  // The same perform rule as the bank, written from the specification
  logic              performed_q;
  logic              hit_s50;
  logic              watched_hit;
  logic              watched_increment;
  logic              known_q;
  logic [ WordW-1:0] shadow_q;
  logic [ WordW-1:0] shadow_next;
  logic              expect_s50;
  logic [RspDelay:1] expect_q;
  logic [RspDelay:1][WordW-1:0] expect_value_q;

  assign hit_s50 = head.valid && head.req.mem == MEM_NH_COUNTER && slot_s50.valid &&
      !slot_s50.key && seq_ge(
      slot_s50.seq, head.min_seq
  ) && !performed_q;
  assign watched_hit = hit_s50 && IndexW'(head.req.addr) == watch_index;
  assign watched_increment = increment_s50 && index_s50 == watch_index;
  assign expect_s50 = watched_hit && known_q && !head.req.write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) performed_q <= 1'b0;
    else performed_q <= hit_s50;
  end

  always_comb begin
    shadow_next = shadow_q;
    if (watched_increment) begin
      shadow_next[2*HalfW-1:0] = shadow_q[2*HalfW-1:0] + 1'b1;
      shadow_next[WordW-1:2*HalfW] = shadow_q[WordW-1:2*HalfW] + (2 * HalfW)'(bytes_s50);
    end else if (watched_hit && head.req.write) begin
      shadow_next = head.req.wdata[WordW-1:0];
    end else if (watched_hit && head.req.clear) begin
      shadow_next = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q  <= 1'b0;
      shadow_q <= '0;
    end else begin
      shadow_q <= shadow_next;
      if (watched_hit && (head.req.write || head.req.clear)) known_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) expect_q <= '0;
    else expect_q <= {expect_q[RspDelay-1:1], expect_s50};
  end

  always_ff @(posedge clk) begin
    expect_value_q[1] <= shadow_q;
    for (int stage = 2; stage <= RspDelay; stage++) begin
      expect_value_q[stage] <= expect_value_q[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // A read returns every increment of the word since its last clear or write,
  // each once, and a read with clear leaves exactly the later increments.
  always_comb begin
    if (rst_n && started_q) begin
      a_response : assert (!expect_q[RspDelay] || rsp.valid);
      a_count : assert (!expect_q[RspDelay] || rsp.rdata[WordW-1:0] == expect_value_q[RspDelay]);
      a_clean : assert (!expect_q[RspDelay] || !rsp.err_uncorr);
      a_done : assert (done.valid == performed_q);
    end
  end

  // REACHABILITY
  // A read with clear that returns three packets counted since a clear, the
  // last of them in the slot just ahead of the read, so it was forwarded.
  logic              from_clear_q;
  logic              last_slot_increment_q;
  logic [RspDelay:1] meta_clear_q;
  logic [RspDelay:1] meta_forwarded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      from_clear_q <= 1'b0;
      last_slot_increment_q <= 1'b0;
      meta_clear_q <= '0;
      meta_forwarded_q <= '0;
    end else begin
      if (watched_hit && head.req.write) from_clear_q <= 1'b0;
      else if (watched_hit && head.req.clear) from_clear_q <= 1'b1;
      last_slot_increment_q <= watched_increment;
      meta_clear_q <= {meta_clear_q[RspDelay-1:1], expect_s50 && head.req.clear && from_clear_q};
      meta_forwarded_q <= {meta_forwarded_q[RspDelay-1:1], expect_s50 && last_slot_increment_q};
    end
  end

  always_comb begin
    if (rst_n && started_q) begin
      c_forward :
      cover (expect_q[RspDelay] && meta_clear_q[RspDelay] &&
                         meta_forwarded_q[RspDelay] && rsp.rdata[1:0] == 2'd3);
    end
  end

endmodule
