// =============================================================================
// sgb_ecc_inject.sv : armed bit flips on one array write
// =============================================================================

module sgb_ecc_inject
  import sgb_pkg::*;
#(
  parameter int unsigned CODE_W = 72,
  parameter array_e      ARRAY  = ARR_FILTER
) (
  input logic clk_i,
  input logic rst_ni,

  input  ecc_inject_t              inject_i,
  input  logic                     write_i,
  input  logic        [CODE_W-1:0] code_i,
  output logic        [CODE_W-1:0] code_o,
  output logic                     done_o
);

  `include "sgb_assert.svh"

  logic              used_q;
  logic              apply;
  logic [CODE_W-1:0] flip;

  assign apply = inject_i.arm && (inject_i.array == ARRAY) && write_i && !used_q;

  // Bit numbers past the codeword flip nothing, and the arming still counts as used.
  always_comb begin
    for (int unsigned b = 0; b < CODE_W; b++) begin
      flip[b] = apply && ((32'(inject_i.bit_a) == b)
                || (inject_i.double_bit && (32'(inject_i.bit_b) == b)));
    end
  end

  assign code_o = code_i ^ flip;

  // ===========================================================================
  // One use per arming
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= 1'b0;
      done_o <= 1'b0;
    end else begin
      done_o <= apply;
      if (!inject_i.arm) begin
        used_q <= 1'b0;
      end else if (apply) begin
        used_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(single_use, apply |=> !apply)
  `SGB_ASSERT(done_follows_apply, done_o |-> $past(apply))
  `SGB_ASSERT_KNOWN(write_known, write_i)

endmodule
