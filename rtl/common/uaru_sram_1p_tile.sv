// One ASAP7 one-port macro of the kind chosen by the SRAM wrapper.
module uaru_sram_1p_tile
  import uaru_sram_macro_pkg::*;
#(
    parameter macro_e Kind = MACRO_256X32,
    localparam int unsigned MacroW = macro_width(Kind),
    localparam int unsigned MacroAddrW = $clog2(macro_depth(Kind))
) (
    input  logic                  clk,
    input  logic                  ce,
    input  logic                  we,
    input  logic [MacroAddrW-1:0] addr,
    input  logic [    MacroW-1:0] wdata,
    output logic [    MacroW-1:0] rdata
);

  // MACRO INSTANCE
  if (Kind == MACRO_NONE || macro_is_two_port(Kind)) begin : gen_bad_kind
    $error("uaru_sram_1p_tile needs a one-port macro kind");
  end else if (Kind == MACRO_2048X39) begin : gen_2048x39
    fakeram7_2048x39 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (Kind == MACRO_256X256) begin : gen_256x256
    fakeram7_256x256 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (Kind == MACRO_256X32) begin : gen_256x32
    fakeram7_256x32 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (Kind == MACRO_256X34) begin : gen_256x34
    fakeram7_256x34 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (Kind == MACRO_128X64) begin : gen_128x64
    fakeram7_128x64 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (Kind == MACRO_64X256) begin : gen_64x256
    fakeram7_64x256 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (Kind == MACRO_64X28) begin : gen_64x28
    fakeram7_64x28 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (Kind == MACRO_64X25) begin : gen_64x25
    fakeram7_64x25 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (Kind == MACRO_64X21) begin : gen_64x21
    fakeram7_64x21 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end

endmodule
