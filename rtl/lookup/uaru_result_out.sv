// Result FIFO and the result stream.
module uaru_result_out
  import uaru_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      nexthop_output_valid_s50,
    input  result_t                   nexthop_output_result_s50,
    output logic                      m_result_axis_tvalid,
    input  logic                      m_result_axis_tready,
    output logic    [ResultAxisW-1:0] m_result_axis_tdata,
    output logic                      m_result_axis_tlast,
    output logic                      output_intake_release,
    output logic                      output_csr_result_sent
);

  localparam int unsigned PtrW = $clog2(ResultFifoDepth);
  localparam int unsigned StoredW = $clog2(ResultFifoDepth + 1);
  localparam int unsigned HeadDepth = 3;
  localparam int unsigned HeadW = 2;

  // ---------------------------------------------------------------------------
  // RESULT RAM
  // ---------------------------------------------------------------------------
  // Every result is written in stage 50 and read back from the cycle after.
  // A read lands in the head registers one cycle later, so tvalid rises in
  // stage 53 (Latency) when the FIFO was empty.
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [StoredW-1:0] stored_count_q;
  logic [HeadW-1:0] head_count_q;
  logic read_pending_q;
  logic read_issue;
  logic pop;
  result_t ram_rdata;

  // A read is issued only while the head registers can take its data even if
  // the port stalls, so the ready input has no path to the RAM.
  assign read_issue = (stored_count_q != '0) &&
      ((head_count_q + HeadW'(read_pending_q)) < HeadW'(HeadDepth));
  assign pop = m_result_axis_tvalid && m_result_axis_tready;

  uaru_sram_2p #(
      .Depth(ResultFifoDepth),
      .Width(ResultAxisW)
  ) u_ram (
      .clk    (clk),
      .rd_en  (read_issue),
      .rd_addr(read_ptr_q),
      .rd_data(ram_rdata),
      .wr_en  (nexthop_output_valid_s50),
      .wr_addr(write_ptr_q),
      .wr_data(nexthop_output_result_s50)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_ptr_q <= '0;
    else if (nexthop_output_valid_s50) write_ptr_q <= write_ptr_q + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_ptr_q <= '0;
    else if (read_issue) read_ptr_q <= read_ptr_q + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stored_count_q <= '0;
    else if (nexthop_output_valid_s50 != read_issue) begin
      stored_count_q <= nexthop_output_valid_s50 ? stored_count_q + 1'b1 : stored_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_pending_q <= 1'b0;
    else if (read_issue || read_pending_q) read_pending_q <= read_issue;
  end

  // ---------------------------------------------------------------------------
  // HEAD REGISTERS
  // ---------------------------------------------------------------------------
  result_t head_q[HeadDepth];
  result_t head_next[HeadDepth];
  logic [HeadDepth-1:0] head_load;
  logic [HeadW-1:0] fill_index;
  logic [HeadW-1:0] head_count_next;

  assign fill_index = head_count_q - HeadW'(pop);
  assign head_count_next = fill_index + HeadW'(read_pending_q);

  always_comb begin
    for (int i = 0; i < HeadDepth; i++) begin
      head_next[i] = head_q[i];
      head_load[i] = 1'b0;
      if (pop && (i + 1 < HeadDepth)) begin
        head_next[i] = head_q[i+1];
        head_load[i] = 1'b1;
      end
      if (read_pending_q && (fill_index == HeadW'(i))) begin
        head_next[i] = ram_rdata;
        head_load[i] = 1'b1;
      end
    end
  end

  for (genvar i = 0; i < HeadDepth; i++) begin : g_head
    always_ff @(posedge clk) begin
      if (head_load[i]) head_q[i] <= head_next[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_count_q <= '0;
      m_result_axis_tvalid <= 1'b0;
    end else if (pop || read_pending_q) begin
      head_count_q <= head_count_next;
      m_result_axis_tvalid <= head_count_next != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // PORT
  // ---------------------------------------------------------------------------
  assign m_result_axis_tdata = head_q[0];
  assign m_result_axis_tlast = 1'b1;
  assign output_intake_release = pop;
  assign output_csr_result_sent = pop;

endmodule
