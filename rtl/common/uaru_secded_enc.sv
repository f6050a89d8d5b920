// SECDED check bits of a data word.
module uaru_secded_enc
  import uaru_secded_pkg::*;
#(
    parameter int unsigned DataW = 32,
    localparam int unsigned HammingW = uaru_pkg::ecc_hamming_bits(DataW),
    localparam int unsigned CheckW = HammingW + 1
) (
    input  logic [ DataW-1:0] data,
    output logic [CheckW-1:0] check
);

  // Data bits covered by Hamming check bit j
  function automatic logic [DataW-1:0] hamming_mask(input int unsigned j);
    logic [DataW-1:0] mask;
    for (int unsigned i = 0; i < DataW; i++) mask[i] = ((data_position(i) >> j) & 1) != 0;
    return mask;
  endfunction

  // Data bits that appear in the overall parity an odd number of times
  function automatic logic [DataW-1:0] parity_mask();
    logic [DataW-1:0] mask;
    for (int unsigned i = 0; i < DataW; i++) begin
      mask[i] = ~(^HammingW'(data_position(i)));
    end
    return mask;
  endfunction

  // HAMMING BITS
  for (genvar j = 0; j < HammingW; j++) begin : gen_hamming
    localparam logic [DataW-1:0] Mask = hamming_mask(j);
    assign check[j] = ^(data & Mask);
  end

  // OVERALL PARITY
  localparam logic [DataW-1:0] ParityMask = parity_mask();
  assign check[HammingW] = ^(data & ParityMask);

endmodule
