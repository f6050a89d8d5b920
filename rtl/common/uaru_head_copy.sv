// Registered copy of the maintenance head for the memories of one unit.
module uaru_head_copy
  import uaru_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  maint_head_t fabric_unit_head,
    output maint_head_t unit_ram_head
);

  logic                        head_valid_q;
  logic       [BubbleSeqW-1:0] head_min_seq_q;
  maint_req_t                  head_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (fabric_unit_head.valid || head_valid_q) begin
      head_valid_q <= fabric_unit_head.valid;
    end
  end

  // min_seq also moves while no head is up, so it follows every change
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_min_seq_q <= '0;
    end else if (head_min_seq_q != fabric_unit_head.min_seq) begin
      head_min_seq_q <= fabric_unit_head.min_seq;
    end
  end

  always_ff @(posedge clk) begin
    if (fabric_unit_head.valid) head_req_q <= fabric_unit_head.req;
  end

  assign unit_ram_head = '{valid: head_valid_q, min_seq: head_min_seq_q, req: head_req_q};

endmodule
