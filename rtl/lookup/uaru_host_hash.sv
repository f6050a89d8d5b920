// Host table bucket indexes of one key: CRC-32 and CRC-32C, each scaled by multiply-shift.
module uaru_host_hash
  import uaru_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      key_hash_valid_h0,
    input  family_e                   key_hash_family_h0,
    input  logic    [       VrfW-1:0] key_hash_vrf_h0,
    input  logic    [      AddrW-1:0] key_hash_addr_h0,
    output logic                      hash_key_valid_h3,
    output logic    [HostBucketW-1:0] hash_key_bucket0_h3,
    output logic    [HostBucketW-1:0] hash_key_bucket1_h3
);

  // ---------------------------------------------------------------------------
  // MESSAGE AND CODES
  // ---------------------------------------------------------------------------
  localparam int unsigned MsgBytes = 2 + AddrW / 8;  // 18
  localparam int unsigned MsgW = 8 * MsgBytes;
  localparam int unsigned NumPart = 2;
  localparam int unsigned PartW = MsgW / NumPart;
  localparam int unsigned ProductW = HashW + HostBucketW + 1;
  localparam logic [HashW-1:0] PolyCrc32 = 32'hEDB8_8320;
  localparam logic [HashW-1:0] PolyCrc32c = 32'h82F6_3B78;
  localparam logic [HostBucketW:0] BucketCount = (HostBucketW + 1)'(HostBuckets);

  // Reflected CRC with zero start and no final inversion, linear in the message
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

  // What the all-ones start and the final inversion add for an 18-byte message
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

  localparam logic [HashW-1:0][MsgW-1:0] Rows0 = crc_rows(PolyCrc32);
  localparam logic [HashW-1:0][MsgW-1:0] Rows1 = crc_rows(PolyCrc32c);
  localparam logic [HashW-1:0] Offset0 = crc_offset(PolyCrc32);
  localparam logic [HashW-1:0] Offset1 = crc_offset(PolyCrc32c);

  // ---------------------------------------------------------------------------
  // H0: PARTIAL PARITIES
  // ---------------------------------------------------------------------------
  logic [MsgW-1:0] message_h0;
  logic [HashW-1:0] partial0_h0[NumPart];
  logic [HashW-1:0] partial1_h0[NumPart];
  logic [HashW-1:0] partial0_h1[NumPart];
  logic [HashW-1:0] partial1_h1[NumPart];
  logic valid_h1;

  assign message_h0 = {7'd0, key_hash_family_h0, key_hash_vrf_h0, key_hash_addr_h0};

  for (genvar part = 0; part < NumPart; part++) begin : g_part
    for (genvar hash_bit = 0; hash_bit < HashW; hash_bit++) begin : g_bit
      localparam logic [MsgW-1:0] Row0 = Rows0[hash_bit] & (MsgW'({PartW{1'b1}}) << (part * PartW));
      localparam logic [MsgW-1:0] Row1 = Rows1[hash_bit] & (MsgW'({PartW{1'b1}}) << (part * PartW));
      assign partial0_h0[part][hash_bit] = ^(message_h0 & Row0);
      assign partial1_h0[part][hash_bit] = ^(message_h0 & Row1);
    end

    always_ff @(posedge clk) begin
      if (key_hash_valid_h0) begin
        partial0_h1[part] <= partial0_h0[part];
        partial1_h1[part] <= partial1_h0[part];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // H1: COMBINE
  // ---------------------------------------------------------------------------
  logic [HashW-1:0] crc0_h1;
  logic [HashW-1:0] crc1_h1;
  logic [HashW-1:0] crc0_h2;
  logic [HashW-1:0] crc1_h2;
  logic valid_h2;

  always_comb begin
    crc0_h1 = Offset0;
    crc1_h1 = Offset1;
    for (int part = 0; part < NumPart; part++) begin
      crc0_h1 ^= partial0_h1[part];
      crc1_h1 ^= partial1_h1[part];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_h1) begin
      crc0_h2 <= crc0_h1;
      crc1_h2 <= crc1_h1;
    end
  end

  // ---------------------------------------------------------------------------
  // H2: MULTIPLY-SHIFT
  // ---------------------------------------------------------------------------
  logic [ProductW-1:0] product0_h2;
  logic [ProductW-1:0] product1_h2;

  assign product0_h2 = ProductW'(crc0_h2) * ProductW'(BucketCount);
  assign product1_h2 = ProductW'(crc1_h2) * ProductW'(BucketCount);

  always_ff @(posedge clk) begin
    if (valid_h2) begin
      hash_key_bucket0_h3 <= HostBucketW'(product0_h2 >> HashW);
      hash_key_bucket1_h3 <= HostBucketW'(product1_h2 >> HashW);
    end
  end

  // VALID PIPE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_h1 <= 1'b0;
      valid_h2 <= 1'b0;
      hash_key_valid_h3 <= 1'b0;
    end else if (key_hash_valid_h0 || valid_h1 || valid_h2 || hash_key_valid_h3) begin
      valid_h1 <= key_hash_valid_h0;
      valid_h2 <= valid_h1;
      hash_key_valid_h3 <= valid_h2;
    end
  end

endmodule
