// SECDED encoder and decoder side by side at the widths the tables use.
module tb_secded;

  localparam int unsigned Widths[6] = '{8, 16, 32, 72, 224, 243};

  for (genvar w = 0; w < 6; w++) begin : gen_width
    localparam int unsigned DataW = Widths[w];
    localparam int unsigned CheckW = uaru_pkg::ecc_check_bits(DataW);
    localparam int unsigned CodeW = DataW + CheckW;
    // The 8-bit code checks a word against every single and double error at once
    localparam int unsigned Lanes = (DataW == 8) ? 1 + CodeW + CodeW * (CodeW - 1) / 2 : 3;

    logic [       DataW-1:0] enc_data;
    logic [      CheckW-1:0] enc_check;
    logic [ Lanes*DataW-1:0] dec_data;
    logic [Lanes*CheckW-1:0] dec_check;
    logic [ Lanes*DataW-1:0] dec_data_corrected;
    logic [Lanes*CheckW-1:0] dec_syndrome;
    logic [       Lanes-1:0] dec_corrected;
    logic [       Lanes-1:0] dec_uncorrectable;

    uaru_secded_enc #(
        .DataW(DataW)
    ) u_enc (
        .data (enc_data),
        .check(enc_check)
    );

    for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
      uaru_secded_dec #(
          .DataW(DataW)
      ) u_dec (
          .data          (dec_data[lane*DataW+:DataW]),
          .check         (dec_check[lane*CheckW+:CheckW]),
          .data_corrected(dec_data_corrected[lane*DataW+:DataW]),
          .syndrome      (dec_syndrome[lane*CheckW+:CheckW]),
          .corrected     (dec_corrected[lane]),
          .uncorrectable (dec_uncorrectable[lane])
      );
    end
  end

endmodule
