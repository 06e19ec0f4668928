// =============================================================================
// sgb_crc32.sv : CRC-32 update over eight bytes
// =============================================================================

module sgb_crc32 (
  input  logic [31:0] crc_i,
  input  logic [63:0] data_i,
  output logic [31:0] crc_o
);

  `include "sgb_assert.svh"

  // Reflected polynomial 0x04C11DB7, as in zlib
  localparam logic [31:0] POLY_REFLECTED = 32'hEDB8_8320;

  // Bytes go in lane order (data_i[7:0] first), each least significant bit
  // first. Unrolled, this is an XOR network of at most 65 inputs per bit.
  always_comb begin
    logic [31:0] crc;
    crc = crc_i;
    for (int unsigned i = 0; i < 64; i++) begin
      crc = (crc >> 1) ^ ((crc[0] ^ data_i[i]) ? POLY_REFLECTED : 32'h0);
    end
    crc_o = crc;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown({crc_i, data_i})) begin
      assert (!$isunknown(crc_o))
      else $error("%m: CRC of known input is unknown");
    end
  end
`endif

endmodule
