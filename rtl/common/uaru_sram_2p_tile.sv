// One ASAP7 1R1W register-file macro of the kind chosen by the SRAM wrapper.
module uaru_sram_2p_tile
  import uaru_sram_macro_pkg::*;
#(
    parameter macro_e Kind = MACRO_RF_64X64,
    localparam int unsigned MacroW = macro_width(Kind),
    localparam int unsigned MacroAddrW = $clog2(macro_depth(Kind))
) (
    input  logic                  clk,
    input  logic                  rd_en,
    input  logic [MacroAddrW-1:0] rd_addr,
    output logic [    MacroW-1:0] rd_data,
    input  logic                  wr_en,
    input  logic [MacroAddrW-1:0] wr_addr,
    input  logic [    MacroW-1:0] wr_data
);

  // Writes are whole words, so every mask bit is set
  localparam logic [MacroW-1:0] FullMask = '1;

  // MACRO INSTANCE
  if (!macro_is_two_port(Kind)) begin : gen_bad_kind
    $error("uaru_sram_2p_tile needs a register-file macro kind");
  end else if (Kind == MACRO_RF_128X64) begin : gen_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (rd_en),
        .raddr_in (rd_addr),
        .rdata_out(rd_data),
        .wen_in   (wr_en),
        .waddr_in (wr_addr),
        .wdata_in (wr_data),
        .wmask_in (FullMask)
    );
  end else if (Kind == MACRO_RF_64X64) begin : gen_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (rd_en),
        .raddr_in (rd_addr),
        .rdata_out(rd_data),
        .wen_in   (wr_en),
        .waddr_in (wr_addr),
        .wdata_in (wr_data),
        .wmask_in (FullMask)
    );
  end else if (Kind == MACRO_RF_32X46) begin : gen_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (rd_en),
        .raddr_in (rd_addr),
        .rdata_out(rd_data),
        .wen_in   (wr_en),
        .waddr_in (wr_addr),
        .wdata_in (wr_data),
        .wmask_in (FullMask)
    );
  end

endmodule
