// Copies a child or result block into a fresh block with one item added or removed.
module uaru_route_copy
  import uaru_pkg::*;
  import uaru_route_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       control_copy_start,
    input  copy_cmd_t  control_copy_cmd,
    output logic       copy_control_done,      // pulse, every request accepted and every read back
    output logic       copy_control_error,     // with done: an uncorrectable read stopped the copy
    output logic       copy_fabric_req_valid,
    output maint_req_t copy_fabric_req,
    input  logic       fabric_copy_req_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  maint_rsp_t fabric_req_rsp          // data, valid, requester and error only
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned FifoIndexW = $clog2(CopyFifoDepth);
  localparam int unsigned CreditW = CopyCreditW;

  /* verilator lint_off UNUSEDSIGNAL */
  copy_cmd_t cmd_q;  // the word counts held apart
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WordCountW-1:0] src_words_q;
  logic [WordCountW-1:0] dst_words_q;
  logic active_q;
  logic abort_q;
  logic [WordCountW-1:0] read_count_q;  // reads loaded into the request register
  logic [WordCountW-1:0] pop_count_q;  // words shifted into the window
  logic [WordCountW-1:0] emit_count_q;  // new words loaded into the request register
  logic [CreditW-1:0] credit_used_q;  // reads loaded and not yet shifted
  logic [CreditW-1:0] pending_q;  // reads loaded and not yet answered
  logic [TrieNodeW-1:0] window_q[3];  // old words emit-1, emit, emit+1
  logic [TrieNodeW-1:0] fifo_data_q[CopyFifoDepth];
  logic fifo_error_q[CopyFifoDepth];
  logic [FifoIndexW-1:0] fifo_write_q;
  logic [FifoIndexW-1:0] fifo_read_q;
  logic [CreditW-1:0] fifo_fill_q;
  logic rsp_hit;
  logic req_free;
  logic post_read;
  logic post_write;
  logic shift_word;
  logic shift_real;
  logic read_accepted;
  logic finish;
  logic [TrieNodeW-1:0] new_word;
  logic [TrieNodeW-1:0] shift_data;

  assign rsp_hit = active_q && fabric_req_rsp.valid && (fabric_req_rsp.requester == REQ_ROUTE);
  assign req_free = !copy_fabric_req_valid || fabric_copy_req_ready;
  assign read_accepted = copy_fabric_req_valid && fabric_copy_req_ready && !copy_fabric_req.write;

  // STEP SELECT
  // Reads go first while credit lasts, so the fabric queue never runs dry.
  always_comb begin
    post_read = active_q && !abort_q && req_free && (read_count_q < src_words_q) &&
        (credit_used_q < CreditW'(CopyFifoDepth));
    shift_word = active_q && !abort_q && (emit_count_q < dst_words_q) &&
        (pop_count_q < emit_count_q + WordCountW'(2));
    shift_real = pop_count_q < src_words_q;
    if (shift_word && shift_real && fifo_fill_q == '0) shift_word = 1'b0;
    post_write = active_q && !abort_q && !post_read && req_free &&
        (emit_count_q < dst_words_q) && (pop_count_q == emit_count_q + WordCountW'(2));
    shift_data = shift_real ? fifo_data_q[fifo_read_q] : '0;
    finish = active_q && !copy_fabric_req_valid && (pending_q == '0) &&
        (abort_q || (emit_count_q == dst_words_q));
  end

  // NEW WORD
  // The window holds old words emit-1, emit and emit+1, so an insert takes
  // from the first two and a removal from the last two.
  always_comb begin
    logic       [RankW-1:0] entry;
    route_res_t             lane_value;
    new_word = '0;
    entry = '0;
    lane_value = '0;
    if (cmd_q.result) begin
      for (int lane = 0; lane < ResultsPerWord; lane++) begin
        entry = RankW'({emit_count_q, 2'(lane)});
        if (entry < cmd_q.rank) begin
          lane_value = window_q[1][lane*RouteResW+:RouteResW];
        end else if (cmd_q.insert && entry == cmd_q.rank) begin
          lane_value = cmd_q.item[RouteResW-1:0];
        end else if (cmd_q.insert) begin
          lane_value = (lane == 0) ? window_q[0][3*RouteResW+:RouteResW] :
              window_q[1][(lane-1)*RouteResW+:RouteResW];
        end else begin
          lane_value = (lane == ResultsPerWord - 1) ? window_q[2][0+:RouteResW] :
              window_q[1][(lane+1)*RouteResW+:RouteResW];
        end
        if (entry >= cmd_q.count) lane_value = '0;
        new_word[lane*RouteResW+:RouteResW] = lane_value;
      end
    end else begin
      if (RankW'(emit_count_q) < cmd_q.rank) new_word = window_q[1];
      else if (cmd_q.insert && RankW'(emit_count_q) == cmd_q.rank) new_word = cmd_q.item;
      else if (cmd_q.insert) new_word = window_q[0];
      else new_word = window_q[2];
    end
  end

  // COPY CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      abort_q <= 1'b0;
      src_words_q <= '0;
      dst_words_q <= '0;
      read_count_q <= '0;
      pop_count_q <= '0;
      emit_count_q <= '0;
      credit_used_q <= '0;
      pending_q <= '0;
      fifo_write_q <= '0;
      fifo_read_q <= '0;
      fifo_fill_q <= '0;
      copy_fabric_req_valid <= 1'b0;
      copy_control_done <= 1'b0;
      copy_control_error <= 1'b0;
    end else begin
      copy_control_done  <= 1'b0;
      copy_control_error <= 1'b0;
      if (control_copy_start) begin
        active_q <= 1'b1;
        abort_q <= 1'b0;
        src_words_q <= control_copy_cmd.src_words;
        dst_words_q <= control_copy_cmd.dst_words;
        read_count_q <= '0;
        pop_count_q <= '0;
        emit_count_q <= '0;
        credit_used_q <= '0;
        pending_q <= '0;
        fifo_write_q <= '0;
        fifo_read_q <= '0;
        fifo_fill_q <= '0;
      end else if (active_q) begin
        if (post_read || post_write) copy_fabric_req_valid <= 1'b1;
        else if (fabric_copy_req_ready) copy_fabric_req_valid <= 1'b0;
        if (post_read) read_count_q <= read_count_q + WordCountW'(1);
        if (post_write) emit_count_q <= emit_count_q + WordCountW'(1);
        if (shift_word) pop_count_q <= pop_count_q + WordCountW'(1);
        credit_used_q <= credit_used_q + CreditW'(post_read) - CreditW'(shift_word && shift_real);
        pending_q <= pending_q + CreditW'(read_accepted) - CreditW'(rsp_hit);
        if (rsp_hit) fifo_write_q <= fifo_write_q + FifoIndexW'(1);
        if (shift_word && shift_real) fifo_read_q <= fifo_read_q + FifoIndexW'(1);
        fifo_fill_q <= fifo_fill_q + CreditW'(rsp_hit) - CreditW'(shift_word && shift_real);
        if (shift_word && shift_real && fifo_error_q[fifo_read_q]) abort_q <= 1'b1;
        if (finish) begin
          active_q <= 1'b0;
          copy_control_done <= 1'b1;
          copy_control_error <= abort_q;
        end
      end
    end
  end

  // ERROR FLAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < CopyFifoDepth; i++) fifo_error_q[i] <= 1'b0;
    end else if (rsp_hit) begin
      fifo_error_q[fifo_write_q] <= fabric_req_rsp.err_uncorr;
    end
  end

  // DATA PATH
  always_ff @(posedge clk) begin
    if (control_copy_start) cmd_q <= control_copy_cmd;
    if (control_copy_start) begin
      window_q[0] <= '0;
      window_q[1] <= '0;
      window_q[2] <= '0;
    end else if (shift_word) begin
      window_q[0] <= window_q[1];
      window_q[1] <= window_q[2];
      window_q[2] <= shift_data;
    end
    if (rsp_hit) fifo_data_q[fifo_write_q] <= fabric_req_rsp.rdata[TrieNodeW-1:0];
    if (post_read) begin
      copy_fabric_req <= '0;
      copy_fabric_req.requester <= REQ_ROUTE;
      copy_fabric_req.mem <= cmd_q.mem;
      copy_fabric_req.addr <= MaintAddrW'(cmd_q.src_base + BlockAddrW'(read_count_q));
    end else if (post_write) begin
      copy_fabric_req <= '0;
      copy_fabric_req.requester <= REQ_ROUTE;
      copy_fabric_req.mem <= cmd_q.mem;
      copy_fabric_req.addr <= MaintAddrW'(cmd_q.dst_base + BlockAddrW'(emit_count_q));
      copy_fabric_req.write <= 1'b1;
      copy_fabric_req.wdata <= MaintDataW'(new_word);
    end
  end

endmodule
