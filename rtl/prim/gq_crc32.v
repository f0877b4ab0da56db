// Reflected CRC-32 update over W data bits, byte 0 first.
module gq_crc32 #(
    parameter W = 32
) (
    input  wire [ 31:0] crc_in,
    input  wire [W-1:0] data,
    output wire [ 31:0] crc_out
);

  localparam [31:0] POLY_REFLECTED = 32'hEDB8_8320;

  // BIT-SERIAL UPDATE
  // Bytes sit least significant first and each byte is taken from its
  // least significant bit, so the data is consumed from bit 0 upward.
  reg     [31:0] crc;
  integer        i;

  always @* begin
    crc = crc_in;
    for (i = 0; i < W; i = i + 1) crc = (crc >> 1) ^ (POLY_REFLECTED & {32{crc[0] ^ data[i]}});
  end

  assign crc_out = crc;

endmodule
