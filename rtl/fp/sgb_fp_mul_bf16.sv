// =============================================================================
// sgb_fp_mul_bf16.sv : FP32 by BF16 multiplier, two stages
// =============================================================================

module sgb_fp_mul_bf16
  import sgb_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,
  input  logic      valid_i,
  input  fp32_t     a_i,
  input  bf16_t     b_i,
  output logic      valid_o,
  output fp32_t     result_o,
  output fp_flags_t flags_o
);

  `include "sgb_assert.svh"

  localparam int unsigned EXP_W = 11;
  localparam int unsigned SIG_A_W = 24;
  localparam int unsigned SIG_B_W = 8;
  localparam int unsigned PROD_W = SIG_A_W + SIG_B_W;
  localparam int unsigned LZ_A_W = $clog2(SIG_A_W + 1);
  localparam int unsigned LZ_B_W = $clog2(SIG_B_W + 1);
  localparam int unsigned SHIFT_W = $clog2(PROD_W + 1);
  localparam int EXP_BIAS = 127;

  // ===========================================================================
  // Stage 1: classify and multiply
  // ===========================================================================

  logic                      sign;
  logic                      nan_a;
  logic                      nan_b;
  logic                      inf_a;
  logic                      inf_b;
  logic                      zero_a;
  logic                      zero_b;
  logic        [SIG_A_W-1:0] sig_a;
  logic        [SIG_B_W-1:0] sig_b;
  logic        [ LZ_A_W-1:0] lead_zeros_a;
  logic        [ LZ_B_W-1:0] lead_zeros_b;
  logic signed [  EXP_W-1:0] exp_a;
  logic signed [  EXP_W-1:0] exp_b;
  logic signed [  EXP_W-1:0] exp_top;
  logic signed [  EXP_W-1:0] lead_zeros;
  logic signed [  EXP_W-1:0] first_shift;
  logic        [ PROD_W-1:0] product;

  logic                      special;
  fp32_t                     special_result;
  fp_flags_t                 special_flags;

  assign sign   = a_i[31] ^ b_i[15];
  assign nan_a  = (a_i[30:23] == 8'hFF) && (a_i[22:0] != '0);
  assign nan_b  = (b_i[14:7] == 8'hFF) && (b_i[6:0] != '0);
  assign inf_a  = (a_i[30:0] == 31'h7F80_0000);
  assign inf_b  = (b_i[14:0] == 15'h7F80);
  assign zero_a = (a_i[30:0] == '0);
  assign zero_b = (b_i[14:0] == '0);

  // Specials
  always_comb begin
    special        = 1'b1;
    special_result = FP_QNAN;
    special_flags  = '0;
    if (nan_a || nan_b) begin
      special_flags[4] = (nan_a && !a_i[22]) || (nan_b && !b_i[6]);
    end else if ((inf_a && zero_b) || (inf_b && zero_a)) begin
      special_flags[4] = 1'b1;
    end else if (inf_a || inf_b) begin
      special_result = {sign, 31'h7F80_0000};
    end else if (zero_a || zero_b) begin
      special_result = {sign, 31'd0};
    end else begin
      special = 1'b0;
    end
  end

  assign sig_a   = {a_i[30:23] != '0, a_i[22:0]};
  assign sig_b   = {b_i[14:7] != '0, b_i[6:0]};
  assign product = PROD_W'(sig_a) * PROD_W'(sig_b);

  sgb_fp_lzc #(
    .WIDTH  (SIG_A_W),
    .COUNT_W(LZ_A_W)
  ) u_lzc_a (
    .value_i(sig_a),
    .count_o(lead_zeros_a)
  );

  sgb_fp_lzc #(
    .WIDTH  (SIG_B_W),
    .COUNT_W(LZ_B_W)
  ) u_lzc_b (
    .value_i(sig_b),
    .count_o(lead_zeros_b)
  );

  // Exponent of the product if its leading one sat in the top bit
  assign exp_a       = (a_i[30:23] == '0) ? EXP_W'(1) : EXP_W'(a_i[30:23]);
  assign exp_b       = (b_i[14:7] == '0) ? EXP_W'(1) : EXP_W'(b_i[14:7]);
  assign exp_top     = exp_a + exp_b - EXP_W'(EXP_BIAS - 1);

  // The sum of the operands' leading zero counts equals the product's count
  // or falls one short, so stage 2 shifts by the sum, clamped at the
  // subnormal boundary, then by one more bit if the top bit is still clear.
  assign lead_zeros  = EXP_W'(lead_zeros_a) + EXP_W'(lead_zeros_b);
  assign first_shift = (lead_zeros < exp_top - EXP_W'(1)) ? lead_zeros : exp_top - EXP_W'(1);

  logic                     valid_q;
  logic                     special_q;
  fp32_t                    special_result_q;
  fp_flags_t                special_flags_q;
  logic                     sign_q;
  logic        [PROD_W-1:0] product_q;
  logic signed [ EXP_W-1:0] exp_top_q;
  logic signed [ EXP_W-1:0] first_shift_q;
  logic                     may_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    special_q        <= special;
    special_result_q <= special_result;
    special_flags_q  <= special_flags;
    sign_q           <= sign;
    product_q        <= product;
    exp_top_q        <= exp_top;
    first_shift_q    <= first_shift;
    may_shift_q      <= (lead_zeros < exp_top - EXP_W'(1));
  end

  // ===========================================================================
  // Stage 2: normalize, denormalize and round
  // ===========================================================================

  logic  [ SHIFT_W-1:0] left_shift;
  logic  [ SHIFT_W-1:0] right_shift;
  logic  [2*PROD_W-1:0] right_shifted;
  logic  [  PROD_W-1:0] shifted;
  logic                 shifted_sticky;
  logic                 extra_shift;
  logic  [  PROD_W-1:0] norm_sig;
  logic  [   EXP_W-1:0] norm_exp;
  fp32_t                rounded;
  logic                 overflow;
  logic                 underflow;
  logic                 inexact;

  assign left_shift = first_shift_q[SHIFT_W-1:0];
  assign right_shift = (first_shift_q < -$signed(
    EXP_W'(PROD_W)
  )) ? SHIFT_W'(PROD_W) : SHIFT_W'(-first_shift_q);
  assign right_shifted = {product_q, {PROD_W{1'b0}}} >> right_shift;

  always_comb begin
    if (first_shift_q >= 0) begin
      shifted        = product_q << left_shift;
      shifted_sticky = 1'b0;
    end else begin
      shifted        = right_shifted[2*PROD_W-1-:PROD_W];
      shifted_sticky = |right_shifted[PROD_W-1:0];
    end
  end

  assign extra_shift = may_shift_q && !shifted[PROD_W-1];
  assign norm_sig    = extra_shift ? {shifted[PROD_W-2:0], 1'b0} : shifted;

  // Exponent 1 whenever the clamp or a right shift applied
  always_comb begin
    if (first_shift_q < 0) begin
      norm_exp = EXP_W'(1);
    end else begin
      norm_exp = EXP_W'(exp_top_q - first_shift_q - EXP_W'(extra_shift));
    end
  end

  sgb_fp_round #(
    .SIG_W(PROD_W),
    .EXP_W(EXP_W)
  ) u_round (
    .sign_i     (sign_q),
    .exp_i      (norm_exp),
    .sig_i      (norm_sig),
    .sticky_i   (shifted_sticky),
    .result_o   (rounded),
    .overflow_o (overflow),
    .underflow_o(underflow),
    .inexact_o  (inexact)
  );

  logic      valid_out_q;
  fp32_t     result_q;
  fp_flags_t flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_out_q <= 1'b0;
    end else begin
      valid_out_q <= valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (special_q) begin
      result_q <= special_result_q;
      flags_q  <= special_flags_q;
    end else begin
      result_q <= rounded;
      flags_q  <= {1'b0, 1'b0, overflow, underflow, inexact};
    end
  end

  assign valid_o  = valid_out_q;
  assign result_o = result_q;
  assign flags_o  = flags_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT_FP_RESULT(2)

endmodule
