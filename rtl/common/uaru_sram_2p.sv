// Two-port RAM (one read port, one write port) with a one-cycle registered read.
module uaru_sram_2p
  import uaru_sram_macro_pkg::*;
#(
    parameter  int unsigned Depth = 1024,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    output logic [Width-1:0] rd_data,  // valid in the cycle after a read, undefined otherwise
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [Width-1:0] wr_data
);

  // A read of the word written in the same cycle returns undefined data, so
  // callers forward the write data themselves.

`ifdef SYNTHESIS
  localparam macro_e Kind = pick_macro(1'b1, Depth, Width);
`elsif UARU_USE_MACROS
  localparam macro_e Kind = pick_macro(1'b1, Depth, Width);
`else
  localparam macro_e Kind = MACRO_NONE;
`endif

  if (Kind == MACRO_NONE) begin : gen_flops

    // FLOP ARRAY
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (wr_en) mem[wr_addr] <= wr_data;
    end

    always_ff @(posedge clk) begin
      if (rd_en) rd_data <= mem[rd_addr];
    end

  end else begin : gen_macros

    localparam int unsigned MacroW = macro_width(Kind);
    localparam int unsigned MacroAddrW = $clog2(macro_depth(Kind));
    localparam int unsigned Rows = tile_rows(Kind, Depth);
    localparam int unsigned Columns = tile_columns(Kind, Width);
    localparam int unsigned PaddedW = Columns * MacroW;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [PaddedW-1:0] wr_data_padded;
    logic [   RowW-1:0] rd_row;
    logic [   RowW-1:0] wr_row;
    logic [PaddedW-1:0] row_rdata      [Rows];

    assign wr_data_padded = PaddedW'(wr_data);

    if (Rows > 1) begin : gen_row_select
      assign rd_row = RowW'(rd_addr >> MacroAddrW);
      assign wr_row = RowW'(wr_addr >> MacroAddrW);
    end else begin : gen_one_row
      assign rd_row = '0;
      assign wr_row = '0;
    end

    // MACRO ARRAY
    for (genvar r = 0; r < Rows; r++) begin : gen_row
      for (genvar c = 0; c < Columns; c++) begin : gen_column
        uaru_sram_2p_tile #(
            .Kind(Kind)
        ) u_tile (
            .clk    (clk),
            .rd_en  (rd_en && (rd_row == RowW'(r))),
            .rd_addr(MacroAddrW'(rd_addr)),
            .rd_data(row_rdata[r][c*MacroW+:MacroW]),
            .wr_en  (wr_en && (wr_row == RowW'(r))),
            .wr_addr(MacroAddrW'(wr_addr)),
            .wr_data(wr_data_padded[c*MacroW+:MacroW])
        );
      end
    end

    // Padding bits of the last column are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedW-1:0] rd_data_padded;
    /* verilator lint_on UNUSEDSIGNAL */

    // READ ROW
    if (Rows > 1) begin : gen_row_mux
      logic [RowW-1:0] read_row;

      always_ff @(posedge clk) begin
        if (rd_en) read_row <= rd_row;
      end

      assign rd_data_padded = row_rdata[read_row];
    end else begin : gen_row_direct
      assign rd_data_padded = row_rdata[0];
    end
    assign rd_data = rd_data_padded[Width-1:0];

  end

endmodule
