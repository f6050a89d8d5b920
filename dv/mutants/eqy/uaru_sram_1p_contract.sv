// One-port RAM seen through its port contract, with read data zeroed where the port leaves it undefined.
module uaru_sram_1p_contract #(
    parameter  int unsigned Depth = 8,
    parameter  int unsigned Width = 4,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata_defined
);

  logic [Width-1:0] rdata;
  logic             read_q;

  uaru_sram_1p #(
      .Depth(Depth),
      .Width(Width)
  ) u_sram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_q <= 1'b0;
    else read_q <= en && !we;
  end

  assign rdata_defined = read_q ? rdata : '0;

endmodule
