// =============================================================================
// sgb_reduce_add.sv : FP32 adder that carries accumulated flags
// =============================================================================

module sgb_reduce_add
  import sgb_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,
  input  logic      valid_i,
  input  fp32_t     a_i,
  input  fp32_t     b_i,
  input  fp_flags_t flags_a_i,
  input  fp_flags_t flags_b_i,
  output logic      valid_o,
  output fp32_t     sum_o,
  output fp_flags_t flags_o
);

  `include "sgb_assert.svh"

  fp_flags_t add_flags;
  fp_flags_t carried_q1;
  fp_flags_t carried_q2;

  sgb_fp_add u_add (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (valid_i),
    .a_i     (a_i),
    .b_i     (b_i),
    .sub_i   (1'b0),
    .valid_o (valid_o),
    .result_o(sum_o),
    .flags_o (add_flags)
  );

  // Operand flags ride beside the two adder stages
  always_ff @(posedge clk_i) begin
    carried_q1 <= flags_a_i | flags_b_i;
    carried_q2 <= carried_q1;
  end

  assign flags_o = add_flags | carried_q2;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(valid_after_two, valid_i |=> ##1 valid_o)
  `SGB_ASSERT_KNOWN(flags_known, valid_o ? flags_o : '0)

endmodule
