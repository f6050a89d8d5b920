// Formal harness for the intake credits, the result FIFO and the fixed latency.
module uaru_result_path_formal
  import uaru_pkg::*;
#(
    localparam int unsigned LastStage = Latency,  // stages 1 to L are tracked
    localparam int unsigned TagW      = 8
) (
    input logic clk,
    input logic rst_n,
    input logic s_key_axis_tvalid,
    input logic m_result_axis_tready,
    input logic fabric_intake_init_done,
    input logic maint_intake_pending,
    input logic watch                     // follow the key accepted in this cycle
);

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
  // DESIGN
  // ---------------------------------------------------------------------------
  // Profiles and key fields do not reach the credits or the FIFO, so they
  // are tied off. Stages 1 to 53 of the other units are a delay line here.
  profile_t [NumProfile-1:0]  csr_intake_profile;
  logic                       s_key_axis_tready;
  logic                       output_intake_release;
  logic                       m_result_axis_tvalid;
  logic     [ResultAxisW-1:0] m_result_axis_tdata;
  result_t                    result_head;
  logic                       nexthop_output_valid_s53;
  result_t                    nexthop_output_result_s53;

  assign csr_intake_profile = '0;

  uaru_key_intake u_key_intake (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .s_key_axis_tvalid       (s_key_axis_tvalid),
      .s_key_axis_tready       (s_key_axis_tready),
      .s_key_axis_tdata        ('0),
      .s_key_axis_tlast        (1'b1),
      .csr_intake_profile      (csr_intake_profile),
      .fabric_intake_init_done (fabric_intake_init_done),
      .maint_intake_pending    (maint_intake_pending),
      .scrub_intake_request    (1'b0),
      .scrub_intake_force      (1'b0),
      .output_intake_release   (output_intake_release),
      .intake_fabric_slot_s1   (),
      .intake_route_key_s4     (),
      .intake_csr_key_accepted (),
      .intake_csr_bubble_forced()
  );

  uaru_result_out u_result_out (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .nexthop_output_valid_s53 (nexthop_output_valid_s53),
      .nexthop_output_result_s53(nexthop_output_result_s53),
      .m_result_axis_tvalid     (m_result_axis_tvalid),
      .m_result_axis_tready     (m_result_axis_tready),
      .m_result_axis_tdata      (m_result_axis_tdata),
      .m_result_axis_tlast      (),
      .output_intake_release    (output_intake_release),
      .output_csr_result_sent   ()
  );

  assign result_head = result_t'(m_result_axis_tdata);

  // ---------------------------------------------------------------------------
  // KEY TRACKING
  // ---------------------------------------------------------------------------
  // Every stage carries a key flag, a clean flag (no stall of the result port
  // since acceptance), a mark for the one watched key and a tag. A key's tag
  // is its number, and any other slot carries the number of keys accepted
  // before it. Only the mark travels through the result FIFO, which is enough
  // because the watched key is any key.
  typedef struct packed {
    logic            key;
    logic            clean;
    logic            mark;
    logic [TagW-1:0] tag;
  } track_t;

  logic                 accept;
  logic                 stall;
  logic                 pop;
  logic                 watch_now;
  logic   [   TagW-1:0] key_count_q;
  logic   [   TagW-1:0] pop_count_q;
  logic                 watch_taken_q;
  logic                 watch_live_q;
  logic   [   TagW-1:0] watch_tag_q;
  track_t [LastStage:1] track_q;

  assign accept = s_key_axis_tvalid && s_key_axis_tready;
  assign stall = m_result_axis_tvalid && !m_result_axis_tready;
  assign pop = m_result_axis_tvalid && m_result_axis_tready;
  assign watch_now = accept && watch && !watch_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_count_q <= '0;
      pop_count_q <= '0;
    end else begin
      if (accept) key_count_q <= key_count_q + 1'b1;
      if (pop) pop_count_q <= pop_count_q + 1'b1;
    end
  end

  // The watched key leaves when its number comes up
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_taken_q <= 1'b0;
      watch_live_q  <= 1'b0;
      watch_tag_q   <= '0;
    end else if (watch_now) begin
      watch_taken_q <= 1'b1;
      watch_live_q  <= 1'b1;
      watch_tag_q   <= key_count_q;
    end else if (pop && (pop_count_q == watch_tag_q)) begin
      watch_live_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q <= '0;
    end else begin
      track_q[1] <= '{key: accept, clean: !stall, mark: watch_now, tag: key_count_q};
      for (int s = 2; s <= LastStage; s++) begin
        track_q[s] <= '{
            key: track_q[s-1].key,
            clean: track_q[s-1].clean && !stall,
            mark: track_q[s-1].mark,
            tag: track_q[s-1].tag
        };
      end
    end
  end

  assign nexthop_output_valid_s53 = track_q[StageResult].key;

  always_comb begin
    nexthop_output_result_s53 = '0;
    nexthop_output_result_s53.tag[0] = track_q[StageResult].mark;
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n)
      a_no_overflow :
      assert (!nexthop_output_valid_s53 || (u_result_out.stored_count_q < ResultFifoDepth));
  end

  always_comb begin
    if (rst_n) a_outstanding : assert ((u_key_intake.credit_count_q <= Latency + 1));
  end

  always_comb begin
    if (rst_n)
      a_credit_count : assert ((TagW'(u_key_intake.credit_count_q) == key_count_q - pop_count_q));
  end

  // The watched result leaves exactly when its number comes up, so results
  // leave in key order, once each
  always_comb begin
    if (rst_n)
      a_order :
      assert (!pop || (result_head.tag[0] == (watch_live_q && (pop_count_q == watch_tag_q))));
  end

  // A key with no stall in its flight is next to leave, with tvalid
  // asserted, exactly L cycles after acceptance
  always_comb begin
    if (rst_n)
      a_latency :
      assert (!(track_q[Latency].key && track_q[Latency].clean) || (m_result_axis_tvalid && (track_q[Latency].tag == pop_count_q)));
  end

  // ---------------------------------------------------------------------------
  // INDUCTION INVARIANTS
  // ---------------------------------------------------------------------------
  // Tags run down the stages without gaps, and every key older than stage 53
  // sits in the head registers, the two read stages or the RAM.
  logic [     2:0] head_count;
  logic            read_s1;
  logic            read_s2;
  logic [     6:0] stored;
  logic [TagW-1:0] fifo_count;
  logic [     1:0] gap;

  assign head_count = u_result_out.head_count_q;
  assign read_s1    = u_result_out.read_s1_q;
  assign read_s2    = u_result_out.read_s2_q;
  assign stored     = u_result_out.stored_count_q;
  assign fifo_count = TagW'(head_count) + TagW'(read_s1) + TagW'(read_s2) + TagW'(stored);

  always_comb begin
    if (rst_n) h_chain_top : assert ((key_count_q == track_q[1].tag + TagW'(track_q[1].key)));
  end

  for (genvar s = 1; s < LastStage; s++) begin : g_chain
    always_comb begin
      if (rst_n) h_chain : assert ((track_q[s].tag == track_q[s+1].tag + TagW'(track_q[s+1].key)));
    end
  end

  always_comb begin
    if (rst_n) h_fifo_count : assert ((track_q[StageResult].tag == pop_count_q + fifo_count));
  end

  always_comb begin
    if (rst_n)
      h_ready_credit : assert (!s_key_axis_tready || (u_key_intake.credit_count_q <= Latency));
  end

  always_comb begin
    if (rst_n) h_ready_init : assert (!s_key_axis_tready || u_key_intake.init_done_q);
  end

  always_comb begin
    if (rst_n) h_release_is_pop : assert ((output_intake_release == pop));
  end

  // The head registers fill from slot 0 and tvalid shows a non-empty head
  always_comb begin
    if (rst_n) h_head_bound : assert ((32'(head_count) + 32'(read_s1) + 32'(read_s2) <= 4));
  end

  always_comb begin
    if (rst_n) h_valid_is_head : assert ((m_result_axis_tvalid == (head_count != '0)));
  end

  // While the RAM holds a result, the head and the two read stages hold three
  always_comb begin
    if (rst_n)
      h_shape : assert ((stored == '0) || (32'(head_count) + 32'(read_s1) + 32'(read_s2) >= 3));
  end

  // A forwarded read is always a read
  always_comb begin
    if (rst_n) h_forward_s1 : assert (!u_result_out.forward_s1_q || read_s1);
  end

  always_comb begin
    if (rst_n) h_forward_s2 : assert (!u_result_out.forward_s2_q || read_s2);
  end

  // Marks of the head registers, the read stages and the RAM words
  logic [3:0] head_mark;
  logic s2_mark;
  logic s1_mark;
  logic [ResultFifoDepth-1:0] ram_mark;
  logic [5:0] read_ptr;
  logic [5:0] write_ptr;
  logic [5:0] pin_read_addr;
  logic [5:0] pin_write_addr;
  logic pin_read;
  logic pin_write;
  logic [TagW-1:0] watch_ahead;

  assign watch_ahead = watch_tag_q - pop_count_q;

  for (genvar e = 0; e < 4; e++) begin : g_head_mark
    assign head_mark[e] = u_result_out.head_q[e][0];

    always_comb begin
      if (rst_n)
        h_head_mark :
        assert ((32'(head_count) <= e) ||
                (head_mark[e] == (watch_live_q && (watch_ahead == TagW'(e)))));
    end
  end

  assign read_ptr = u_result_out.read_ptr_q;
  assign write_ptr = u_result_out.write_ptr_q;
  assign pin_read = u_result_out.u_ram.gen_flops.rd_en_q;
  assign pin_read_addr = u_result_out.u_ram.gen_flops.rd_addr_q;
  assign pin_write = u_result_out.u_ram.gen_flops.wr_en_q;
  assign pin_write_addr = u_result_out.u_ram.gen_flops.wr_addr_q;

  // The RAM's pin registers hold the last read and the last write
  always_comb begin
    if (rst_n) h_pin_read : assert (pin_read == read_s1);
  end

  always_comb begin
    if (rst_n) h_pin_read_addr : assert (!read_s1 || (pin_read_addr == read_ptr - 6'd1));
  end

  always_comb begin
    if (rst_n) h_pin_write_addr : assert (!pin_write || (pin_write_addr == write_ptr - 6'd1));
  end

  assign s2_mark = u_result_out.read_data_s2[0];
  assign s1_mark = u_result_out.forward_s1_q ? u_result_out.forward_data_s1_q[0] :
      u_result_out.u_ram.gen_flops.mem[pin_read_addr][0];

  always_comb begin
    if (rst_n)
      h_s2_mark :
      assert (!read_s2 || (s2_mark == (watch_live_q && (watch_ahead == TagW'(head_count)))));
  end

  always_comb begin
    if (rst_n)
      h_s1_mark :
      assert (!read_s1 || (s1_mark == (watch_live_q &&
              (watch_ahead == TagW'(head_count) + TagW'(read_s2)))));
  end

  always_comb begin
    if (rst_n) h_write_ptr : assert (write_ptr == read_ptr + 6'(stored));
  end

  // A word written in the last cycle is still in the write pin registers
  for (genvar e = 0; e < ResultFifoDepth; e++) begin : g_ram_mark
    logic [5:0] offset;

    assign ram_mark[e] = (pin_write && (pin_write_addr == 6'(e))) ?
        u_result_out.u_ram.gen_flops.wr_data_q[0] : u_result_out.u_ram.gen_flops.mem[e][0];
    assign offset = 6'(e) - read_ptr;

    always_comb begin
      if (rst_n)
        h_ram_mark :
        assert ((32'(offset) >= 32'(stored)) || (ram_mark[e] == (watch_live_q &&
                (watch_ahead == TagW'(head_count) + TagW'(read_s2) + TagW'(read_s1) +
                 TagW'(offset)))));
    end
  end

  // Only the watched key is marked, and it is live until its number comes up
  for (genvar s = 1; s <= StageResult; s++) begin : g_mark
    always_comb begin
      if (rst_n)
        h_mark :
        assert (!track_q[s].mark || (track_q[s].key && watch_live_q &&
                (track_q[s].tag == watch_tag_q)));
    end
  end

  logic [StageResult:1] pipe_mark;

  for (genvar s = 1; s <= StageResult; s++) begin : g_pipe_mark
    assign pipe_mark[s] = track_q[s].mark;
  end

  always_comb begin
    if (rst_n) h_watch_taken : assert (!watch_live_q || watch_taken_q);
  end

  always_comb begin
    if (rst_n)
      h_watch_where : assert (!watch_live_q || (pipe_mark != '0) || (watch_ahead < fifo_count));
  end

  always_comb begin
    if (rst_n) h_watch_live : assert (!watch_live_q || (32'(watch_ahead) <= Latency + 1));
  end

  // A result written in stage 53 is in the RAM or the first read stage in
  // stage 54 and no further than the second read stage in stage 55
  always_comb begin
    if (rst_n)
      h_stage54 :
      assert (!track_q[StageResult+1].key || (32'(track_q[StageResult+1].tag - pop_count_q) >= 32'(head_count) + 32'(read_s2)));
  end

  always_comb begin
    if (rst_n)
      h_stage55 :
      assert (!track_q[StageResult+2].key || (32'(track_q[StageResult+2].tag - pop_count_q) >= 32'(head_count)));
  end

  // Cycles before the result at FIFO position p reaches the head, with the port never stalling
  always_comb begin
    if (stored != '0) gap = 2'd0;
    else if (head_count >= 3'd2) gap = 2'd0;
    else if (head_count == 3'd1) gap = (read_s1 && !read_s2) ? 2'd1 : 2'd0;
    else if (read_s2) gap = 2'd1;
    else gap = read_s1 ? 2'd2 : 2'd0;
  end

  for (genvar s = 1; s <= LastStage; s++) begin : g_slack
    logic [TagW-1:0] ahead;
    logic [  TagW:0] leave;

    assign ahead = track_q[s].tag - pop_count_q;
    assign leave = (32'(ahead) < 32'(head_count)) ? (TagW + 1)'(ahead) :
        (TagW + 1)'(ahead) + (TagW + 1)'(gap);

    always_comb begin
      if (rst_n)
        h_slack : assert (!(track_q[s].key && track_q[s].clean) || (32'(leave) + s <= Latency));
    end
  end

  // ---------------------------------------------------------------------------
  // COVER
  // ---------------------------------------------------------------------------
  c_full_credit :
  cover property (@(posedge clk) rst_n && (u_key_intake.credit_count_q == Latency + 1));

  c_latency :
  cover property (@(posedge clk) rst_n && track_q[Latency].key && track_q[Latency].clean && pop);

  c_watch_leaves :
  cover property (@(posedge clk) rst_n && pop && watch_live_q && (pop_count_q == watch_tag_q) &&
                  (pop_count_q != '0));

endmodule
