// Single-port RAM with a one-cycle registered read.
module uaru_sram_1p
  import uaru_sram_macro_pkg::*;
#(
    parameter  int unsigned Depth = 1024,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata   // valid in the cycle after a read, undefined otherwise
);

`ifdef SYNTHESIS
  localparam macro_e Kind = pick_macro(1'b0, Depth, Width);
`elsif UARU_USE_MACROS
  localparam macro_e Kind = pick_macro(1'b0, Depth, Width);
`else
  localparam macro_e Kind = MACRO_NONE;
`endif

  if (Kind == MACRO_NONE) begin : gen_flops

    // FLOP ARRAY
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (en && we) mem[addr] <= wdata;
    end

    always_ff @(posedge clk) begin
      if (en && !we) rdata <= mem[addr];
    end

`ifdef FORMAL
    // Flat view of the array for the proofs of the units built on it
    logic [Depth*Width-1:0] formal_contents;

    for (genvar i = 0; i < Depth; i++) begin : gen_formal_view
      assign formal_contents[i*Width+:Width] = mem[i];
    end
`endif

  end else begin : gen_macros

    localparam int unsigned MacroW = macro_width(Kind);
    localparam int unsigned MacroAddrW = $clog2(macro_depth(Kind));
    localparam int unsigned Rows = tile_rows(Kind, Depth);
    localparam int unsigned Columns = tile_columns(Kind, Width);
    localparam int unsigned PaddedW = Columns * MacroW;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [   PaddedW-1:0] wdata_padded;
    logic [MacroAddrW-1:0] macro_addr;
    logic [      RowW-1:0] row;
    logic [   PaddedW-1:0] row_rdata    [Rows];

    assign wdata_padded = PaddedW'(wdata);
    assign macro_addr   = MacroAddrW'(addr);

    if (Rows > 1) begin : gen_row_select
      assign row = RowW'(addr >> MacroAddrW);
    end else begin : gen_one_row
      assign row = '0;
    end

    // MACRO ARRAY
    for (genvar r = 0; r < Rows; r++) begin : gen_row
      for (genvar c = 0; c < Columns; c++) begin : gen_column
        uaru_sram_1p_tile #(
            .Kind(Kind)
        ) u_tile (
            .clk  (clk),
            .ce   (en && (row == RowW'(r))),
            .we   (we),
            .addr (macro_addr),
            .wdata(wdata_padded[c*MacroW+:MacroW]),
            .rdata(row_rdata[r][c*MacroW+:MacroW])
        );
      end
    end

    // Padding bits of the last column are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedW-1:0] rdata_padded;
    /* verilator lint_on UNUSEDSIGNAL */

    // READ ROW
    if (Rows > 1) begin : gen_row_mux
      logic [RowW-1:0] read_row;

      always_ff @(posedge clk) begin
        if (en && !we) read_row <= row;
      end

      assign rdata_padded = row_rdata[read_row];
    end else begin : gen_row_direct
      assign rdata_padded = row_rdata[0];
    end
    assign rdata = rdata_padded[Width-1:0];

  end

endmodule
