// SRAM wrappers at shapes that land on each macro kind when macros are used.
module tb_sram (
    input logic clk
);

  localparam int unsigned NumOnePort = 10;
  localparam int unsigned OneDepth[NumOnePort] = '{3000, 200, 4096, 512, 64, 100, 64, 64, 64, 1000};
  localparam int unsigned OneWidth[NumOnePort] = '{80, 45, 39, 243, 40, 300, 100, 84, 63, 30};
  localparam int unsigned NumTwoPort = 4;
  localparam int unsigned TwoDepth[NumTwoPort] = '{200, 64, 32, 100};
  localparam int unsigned TwoWidth[NumTwoPort] = '{137, 100, 200, 30};

  for (genvar i = 0; i < NumOnePort; i++) begin : gen_one
    localparam int unsigned Depth = OneDepth[i];
    localparam int unsigned Width = OneWidth[i];
    localparam int unsigned AddrW = $clog2(Depth);

    logic             en;
    logic             we;
    logic [AddrW-1:0] addr;
    logic [Width-1:0] wdata;
    logic [Width-1:0] rdata;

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
  end

  for (genvar i = 0; i < NumTwoPort; i++) begin : gen_two
    localparam int unsigned Depth = TwoDepth[i];
    localparam int unsigned Width = TwoWidth[i];
    localparam int unsigned AddrW = $clog2(Depth);

    logic             rd_en;
    logic [AddrW-1:0] rd_addr;
    logic [Width-1:0] rd_data;
    logic             wr_en;
    logic [AddrW-1:0] wr_addr;
    logic [Width-1:0] wr_data;

    uaru_sram_2p #(
        .Depth(Depth),
        .Width(Width)
    ) u_sram (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );
  end

endmodule
