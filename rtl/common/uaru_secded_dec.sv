// SECDED check and single-bit correction of a stored word.
module uaru_secded_dec
  import uaru_secded_pkg::*;
#(
    parameter int unsigned DataW = 32,
    localparam int unsigned HammingW = uaru_pkg::ecc_hamming_bits(DataW),
    localparam int unsigned CheckW = HammingW + 1
) (
    input  logic [ DataW-1:0] data,
    input  logic [CheckW-1:0] check,
    output logic [ DataW-1:0] data_corrected,
    output logic [CheckW-1:0] syndrome,
    output logic              corrected,       // one bit flipped and repaired, check bits included
    output logic              uncorrectable
);

  localparam int unsigned CodeLength = DataW + HammingW;

  function automatic logic [DataW-1:0] hamming_mask(input int unsigned j);
    logic [DataW-1:0] mask;
    for (int unsigned i = 0; i < DataW; i++) mask[i] = ((data_position(i) >> j) & 1) != 0;
    return mask;
  endfunction

  logic [HammingW-1:0] position;
  logic                parity_error;
  logic                position_valid;

  // SYNDROME
  for (genvar j = 0; j < HammingW; j++) begin : gen_hamming
    localparam logic [DataW-1:0] Mask = hamming_mask(j);
    assign syndrome[j] = (^(data & Mask)) ^ check[j];
  end

  // The overall bit checks the whole received word, stored check bits included
  assign syndrome[HammingW] = (^data) ^ (^check);

  assign position           = syndrome[HammingW-1:0];
  assign parity_error       = syndrome[HammingW];

  // A single error points inside the codeword (0 is the overall parity bit)
  assign position_valid     = (32'(position) <= CodeLength);

  // CORRECTION
  for (genvar i = 0; i < DataW; i++) begin : gen_correct
    localparam logic [HammingW-1:0] Position = HammingW'(data_position(i));
    assign data_corrected[i] = data[i] ^ (parity_error && (position == Position));
  end

  assign corrected     = parity_error && position_valid;
  assign uncorrectable = (parity_error && !position_valid) || (!parity_error && (position != '0));

endmodule
