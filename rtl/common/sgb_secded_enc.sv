// =============================================================================
// sgb_secded_enc.sv : extended Hamming encoder
// =============================================================================

module sgb_secded_enc #(
  parameter  int unsigned DATA_W  = 64,
  localparam int unsigned CHECK_W = sgb_pkg::secded_check_w(DATA_W),
  localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
  input  logic [DATA_W-1:0] data_i,
  output logic [CODE_W-1:0] code_o
);

  `include "sgb_assert.svh"

  localparam int unsigned HAMMING_W = CHECK_W - 1;

  // ===========================================================================
  // Parity-check matrix
  // ===========================================================================

  // Data bit i sits at the i-th Hamming position that is not a power of two.
  function automatic logic [HAMMING_W-1:0][DATA_W-1:0] parity_masks();
    logic        [HAMMING_W-1:0][DATA_W-1:0] masks;
    int unsigned                             position;
    position = 1;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      position++;
      while ((position & (position - 1)) == 0) begin
        position++;
      end
      for (int unsigned j = 0; j < HAMMING_W; j++) begin
        masks[j][i] = ((position >> j) & 1) == 1;
      end
    end
    return masks;
  endfunction

  localparam logic [HAMMING_W-1:0][DATA_W-1:0] MASKS = parity_masks();

  // ===========================================================================
  // Check bits
  // ===========================================================================

  logic [HAMMING_W-1:0] hamming;

  always_comb begin
    for (int unsigned j = 0; j < HAMMING_W; j++) begin
      hamming[j] = ^(data_i & MASKS[j]);
    end
  end

  assign code_o = {(^data_i) ^ (^hamming), hamming, data_i};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(data_i)) begin
      assert (^code_o == 1'b0)
      else $error("%m: codeword parity is odd");
    end
  end
`endif

endmodule
