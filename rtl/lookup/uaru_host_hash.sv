// Host table bucket indexes of both ways, from CRC-32 and CRC-32C of the key.
module uaru_host_hash
  import uaru_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      key_hash_valid_h0,
    input  family_e                   key_hash_family_h0,
    input  logic    [       VrfW-1:0] key_hash_vrf_h0,
    input  logic    [      AddrW-1:0] key_hash_addr_h0,     // IPv4 in bits 31:0, upper bits ignored
    output logic                      hash_key_valid_h3,
    output logic    [HostBucketW-1:0] hash_key_bucket0_h3,
    output logic    [HostBucketW-1:0] hash_key_bucket1_h3
);

  // ---------------------------------------------------------------------------
  // MESSAGE FORMAT
  // ---------------------------------------------------------------------------
  localparam int unsigned NumWay = HostWays;
  localparam int unsigned MsgBytes = 2 + AddrW / 8;  // family, VRF, address
  localparam int unsigned MsgW = 8 * MsgBytes;
  localparam int unsigned NumPart = 2;
  localparam int unsigned PartW = (MsgW + NumPart - 1) / NumPart;
  localparam int unsigned ProductW = HashW + HostBucketW;
  localparam logic [NumWay-1:0][HashW-1:0] Poly = {32'h82F6_3B78, 32'hEDB8_8320};  // way 1, way 0

  // Reflected CRC with zero start value and no final inversion, linear in the
  // message bits
  function automatic logic [HashW-1:0] crc_linear(input logic [MsgW-1:0] msg,
                                                  input logic [HashW-1:0] poly);
    logic [HashW-1:0] crc;
    crc = '0;
    for (int i = 0; i < MsgBytes; i++) begin
      crc ^= {{(HashW - 8) {1'b0}}, msg[MsgW-1-8*i-:8]};
      for (int b = 0; b < 8; b++) begin
        crc = crc[0] ? ((crc >> 1) ^ poly) : (crc >> 1);
      end
    end
    return crc;
  endfunction

  // Term added by the all-ones start value and the final inversion
  function automatic logic [HashW-1:0] crc_offset(input logic [HashW-1:0] poly);
    logic [HashW-1:0] crc;
    crc = '1;
    for (int i = 0; i < MsgBytes; i++) begin
      for (int b = 0; b < 8; b++) begin
        crc = crc[0] ? ((crc >> 1) ^ poly) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  // Row b holds the message bits whose lone CRC has bit b set
  function automatic logic [HashW-1:0][MsgW-1:0] crc_rows(input logic [HashW-1:0] poly);
    logic [HashW-1:0][MsgW-1:0] rows;
    logic [HashW-1:0] column;
    for (int i = 0; i < MsgW; i++) begin
      column = crc_linear(MsgW'(1) << i, poly);
      for (int b = 0; b < HashW; b++) rows[b][i] = column[b];
    end
    return rows;
  endfunction

  function automatic logic [MsgW-1:0] part_mask(input int unsigned part);
    logic [MsgW-1:0] mask;
    for (int i = 0; i < MsgW; i++) begin
      mask[i] = (i / PartW) == part;
    end
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // STAGE H0: PARTIAL HASHES
  // ---------------------------------------------------------------------------
  logic [MsgW-1:0] message_h0;
  logic [HashW-1:0] partial_h1[NumWay][NumPart];
  logic valid_h1;
  logic valid_h2;

  always_comb begin
    message_h0 = {7'd0, key_hash_family_h0, key_hash_vrf_h0, key_hash_addr_h0};
    if (key_hash_family_h0 == FAMILY_IPV4) begin
      message_h0[AddrW-1:Ipv4W] = '0;
    end
  end

  for (genvar way = 0; way < NumWay; way++) begin : g_way
    localparam logic [HashW-1:0][MsgW-1:0] Rows = crc_rows(Poly[way]);

    for (genvar part = 0; part < NumPart; part++) begin : g_part
      localparam logic [MsgW-1:0] Mask = part_mask(part);
      logic [HashW-1:0] partial_h0;

      for (genvar hash_bit = 0; hash_bit < HashW; hash_bit++) begin : g_bit
        localparam logic [MsgW-1:0] Row = Rows[hash_bit] & Mask;
        assign partial_h0[hash_bit] = ^(message_h0 & Row);
      end

      always_ff @(posedge clk) begin
        if (key_hash_valid_h0) partial_h1[way][part] <= partial_h0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_h1          <= 1'b0;
      valid_h2          <= 1'b0;
      hash_key_valid_h3 <= 1'b0;
    end else begin
      if (key_hash_valid_h0 || valid_h1) valid_h1 <= key_hash_valid_h0;
      if (valid_h1 || valid_h2) valid_h2 <= valid_h1;
      if (valid_h2 || hash_key_valid_h3) hash_key_valid_h3 <= valid_h2;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE H1: COMBINE
  // ---------------------------------------------------------------------------
  localparam logic [NumWay-1:0][HashW-1:0] Offset = {crc_offset(Poly[1]), crc_offset(Poly[0])};

  logic [HashW-1:0] hash_h1[NumWay];
  logic [HashW-1:0] hash_h2[NumWay];

  always_comb begin
    for (int way = 0; way < NumWay; way++) begin
      hash_h1[way] = Offset[way];
      for (int part = 0; part < NumPart; part++) begin
        hash_h1[way] ^= partial_h1[way][part];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_h1) hash_h2 <= hash_h1;
  end

  // ---------------------------------------------------------------------------
  // STAGE H2: MULTIPLY-SHIFT
  // ---------------------------------------------------------------------------
  // The bucket count is a constant, so the product is a short sum of shifted
  // copies of the hash.
  logic [ProductW-1:0] product_h2[NumWay];

  always_comb begin
    for (int way = 0; way < NumWay; way++) begin
      product_h2[way] = ProductW'(hash_h2[way]) * ProductW'(HostBuckets);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_h2) begin
      hash_key_bucket0_h3 <= product_h2[0][ProductW-1:HashW];
      hash_key_bucket1_h3 <= product_h2[1][ProductW-1:HashW];
    end
  end

endmodule
