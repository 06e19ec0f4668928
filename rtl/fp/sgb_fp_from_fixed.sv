// =============================================================================
// sgb_fp_from_fixed.sv : fixed point to FP32 conversion, two stages
// =============================================================================

module sgb_fp_from_fixed
  import sgb_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         valid_i,
  input  logic  [63:0] value_i,
  input  logic         signed_i,
  input  logic         wide_i,
  input  logic  [ 5:0] frac_i,
  output logic         valid_o,
  output fp32_t        result_o
);

  `include "sgb_assert.svh"

  localparam int unsigned VALUE_W = 64;
  localparam int unsigned LZ_W = $clog2(VALUE_W + 1);
  localparam int unsigned MANT_W = 24;
  localparam int unsigned EXP_W = 8;
  localparam int unsigned PACKED_W = EXP_W + MANT_W - 1;
  localparam int unsigned EXP_TOP = 127 + VALUE_W - 1;

  // ===========================================================================
  // Stage 1: sign, magnitude and leading zeros
  // ===========================================================================

  logic [VALUE_W-1:0] extended;
  logic               negative;
  logic [VALUE_W-1:0] magnitude;
  logic [   LZ_W-1:0] lead_zeros;
  logic               zero;

  always_comb begin
    if (wide_i) begin
      extended = value_i;
    end else if (signed_i) begin
      extended = {{32{value_i[31]}}, value_i[31:0]};
    end else begin
      extended = {32'd0, value_i[31:0]};
    end
  end

  assign negative  = signed_i && extended[VALUE_W-1];
  assign magnitude = negative ? (~extended + VALUE_W'(1)) : extended;

  sgb_fp_lzc #(
    .WIDTH  (VALUE_W),
    .COUNT_W(LZ_W)
  ) u_lzc (
    .value_i(magnitude),
    .count_o(lead_zeros)
  );

  assign zero = (magnitude == '0);

  logic               valid_q;
  logic               negative_q;
  logic               zero_q;
  logic [VALUE_W-1:0] magnitude_q;
  logic [   LZ_W-1:0] lead_zeros_q;
  logic [        5:0] frac_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    negative_q   <= negative;
    zero_q       <= zero;
    magnitude_q  <= magnitude;
    lead_zeros_q <= lead_zeros;
    frac_q       <= frac_i;
  end

  // ===========================================================================
  // Stage 2: normalize, round and scale
  // ===========================================================================

  // Scaling by a power of two only lowers the exponent. The result stays
  // normal (at least 2^-63), so the scaling is exact.
  logic [ VALUE_W-1:0] normalized;
  logic [  MANT_W-2:0] fraction;
  logic                round_bit;
  logic                sticky;
  logic                round_up;
  logic [   EXP_W-1:0] exponent;
  logic [PACKED_W-1:0] packed_value;

  assign normalized   = magnitude_q << lead_zeros_q;
  assign fraction     = normalized[VALUE_W-2-:MANT_W-1];
  assign round_bit    = normalized[VALUE_W-1-MANT_W];
  assign sticky       = |normalized[VALUE_W-2-MANT_W:0];
  assign round_up     = round_bit & (sticky | fraction[0]);
  assign exponent     = EXP_W'(EXP_TOP) - EXP_W'(lead_zeros_q) - EXP_W'(frac_q);
  assign packed_value = {exponent, fraction} + PACKED_W'(round_up);

  logic  valid_out_q;
  fp32_t result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_out_q <= 1'b0;
    end else begin
      valid_out_q <= valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (zero_q) begin
      result_q <= '0;
    end else begin
      result_q <= {negative_q, packed_value[FP_W-2:0]};
    end
  end

  assign valid_o  = valid_out_q;
  assign result_o = result_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT_KNOWN(a_valid_known, valid_i)
  `SGB_ASSERT(a_result_known, valid_o |-> !$isunknown(result_o))
  `SGB_ASSERT(a_latency, valid_o |-> $past(valid_i, 2))
  `SGB_ASSERT(a_issue_completes, valid_i |-> ##2 valid_o)
  `SGB_ASSERT(a_result_finite, valid_o |-> (result_o[30:23] != 8'hFF))

endmodule
