// =============================================================================
// sgb_secded_dec.sv : extended Hamming decoder and corrector
// =============================================================================

module sgb_secded_dec #(
  parameter  int unsigned DATA_W  = 64,
  localparam int unsigned CHECK_W = sgb_pkg::secded_check_w(DATA_W),
  localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
  input  logic [CODE_W-1:0] code_i,
  output logic [DATA_W-1:0] data_o,
  output logic              ce_o,
  output logic              ue_o
);

  `include "sgb_assert.svh"

  localparam int unsigned HAMMING_W = CHECK_W - 1;
  localparam int unsigned LAST_POS = DATA_W + HAMMING_W;

  // ===========================================================================
  // Parity-check matrix
  // ===========================================================================

  function automatic logic [DATA_W-1:0][HAMMING_W-1:0] data_positions();
    logic        [DATA_W-1:0][HAMMING_W-1:0] positions;
    int unsigned                             position;
    position = 1;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      position++;
      while ((position & (position - 1)) == 0) begin
        position++;
      end
      positions[i] = HAMMING_W'(position);
    end
    return positions;
  endfunction

  function automatic logic [HAMMING_W-1:0][DATA_W-1:0] parity_masks();
    logic [   DATA_W-1:0][HAMMING_W-1:0] positions;
    logic [HAMMING_W-1:0][   DATA_W-1:0] masks;
    positions = data_positions();
    for (int unsigned j = 0; j < HAMMING_W; j++) begin
      for (int unsigned i = 0; i < DATA_W; i++) begin
        masks[j][i] = positions[i][j];
      end
    end
    return masks;
  endfunction

  localparam logic [DATA_W-1:0][HAMMING_W-1:0] POSITIONS = data_positions();
  localparam logic [HAMMING_W-1:0][DATA_W-1:0] MASKS = parity_masks();

  // ===========================================================================
  // Syndrome
  // ===========================================================================

  logic [   DATA_W-1:0] data;
  logic [HAMMING_W-1:0] syndrome;
  logic                 odd_parity;

  assign data = code_i[DATA_W-1:0];

  always_comb begin
    for (int unsigned j = 0; j < HAMMING_W; j++) begin
      syndrome[j] = code_i[DATA_W+j] ^ (^(data & MASKS[j]));
    end
  end

  assign odd_parity = ^code_i;

  // ===========================================================================
  // Correction
  // ===========================================================================

  // A syndrome past the last Hamming position with odd parity is three or more
  // flipped bits, so it is reported uncorrectable and nothing is flipped.
  logic syndrome_in_range;

  assign syndrome_in_range = 32'(syndrome) <= LAST_POS;

  always_comb begin
    for (int unsigned i = 0; i < DATA_W; i++) begin
      data_o[i] = data[i] ^ (odd_parity && (syndrome == POSITIONS[i]));
    end
  end

  assign ce_o = odd_parity && syndrome_in_range;
  assign ue_o = (syndrome != '0 && !odd_parity) || (odd_parity && !syndrome_in_range);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(code_i)) begin
      assert (!(ce_o && ue_o))
      else $error("%m: corrected and uncorrectable at once");
    end
  end
`endif

endmodule
