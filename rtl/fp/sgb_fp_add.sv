// =============================================================================
// sgb_fp_add.sv : FP32 adder and subtractor, two stages
// =============================================================================

module sgb_fp_add
  import sgb_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,
  input  logic      valid_i,
  input  fp32_t     a_i,
  input  fp32_t     b_i,
  input  logic      sub_i,
  output logic      valid_o,
  output fp32_t     result_o,
  output fp_flags_t flags_o
);

  `include "sgb_assert.svh"

  localparam int unsigned EXP_W = 11;
  localparam int unsigned MANT_W = 24;
  localparam int unsigned FRAME_W = MANT_W + 3;
  localparam int unsigned SUM_W = FRAME_W + 1;
  localparam int unsigned SHIFT_W = $clog2(SUM_W + 1);
  localparam int unsigned ALIGN_W = MANT_W + FRAME_W - 1;

  // ===========================================================================
  // Stage 1: classify, order by magnitude, align and add
  // ===========================================================================

  logic                    sign_a;
  logic                    sign_b;
  logic                    nan_a;
  logic                    nan_b;
  logic                    snan_a;
  logic                    snan_b;
  logic                    inf_a;
  logic                    inf_b;
  logic                    swap;
  logic      [       30:0] larger;
  logic      [       30:0] smaller;
  logic                    sign_large;
  logic                    sign_small;
  logic      [        7:0] exp_a;
  logic      [        7:0] exp_b;
  logic      [        7:0] exp_large;
  logic      [        7:0] exp_diff;
  logic      [        4:0] align_shift;
  logic      [ MANT_W-1:0] sig_large;
  logic      [ MANT_W-1:0] sig_small;
  logic      [ALIGN_W-1:0] aligned;
  logic      [FRAME_W-1:0] frame_large;
  logic      [FRAME_W-1:0] frame_small;
  logic                    effective_sub;
  logic      [  SUM_W-1:0] sum;

  logic                    special;
  fp32_t                   special_result;
  fp_flags_t               special_flags;

  assign sign_a = a_i[31];
  assign sign_b = b_i[31] ^ sub_i;
  assign nan_a  = (a_i[30:23] == 8'hFF) && (a_i[22:0] != '0);
  assign nan_b  = (b_i[30:23] == 8'hFF) && (b_i[22:0] != '0);
  assign snan_a = nan_a && !a_i[22];
  assign snan_b = nan_b && !b_i[22];
  assign inf_a  = (a_i[30:0] == 31'h7F80_0000);
  assign inf_b  = (b_i[30:0] == 31'h7F80_0000);

  // Specials
  always_comb begin
    special        = 1'b1;
    special_result = FP_QNAN;
    special_flags  = '0;
    if (nan_a || nan_b) begin
      special_flags[4] = snan_a | snan_b;
    end else if (inf_a && inf_b && (sign_a != sign_b)) begin
      special_flags[4] = 1'b1;
    end else if (inf_a) begin
      special_result = {sign_a, a_i[30:0]};
    end else if (inf_b) begin
      special_result = {sign_b, b_i[30:0]};
    end else begin
      special = 1'b0;
    end
  end

  // Order by magnitude
  assign swap = (b_i[30:0] > a_i[30:0]);
  assign larger = swap ? b_i[30:0] : a_i[30:0];
  assign smaller = swap ? a_i[30:0] : b_i[30:0];
  assign sign_large = swap ? sign_b : sign_a;
  assign sign_small = swap ? sign_a : sign_b;

  // Subnormals use exponent 1 and no hidden bit. Both exponent differences
  // are formed beside the magnitude comparison.
  assign exp_a = (a_i[30:23] == '0) ? 8'd1 : a_i[30:23];
  assign exp_b = (b_i[30:23] == '0) ? 8'd1 : b_i[30:23];
  assign exp_large = swap ? exp_b : exp_a;
  assign exp_diff = swap ? (exp_b - exp_a) : (exp_a - exp_b);
  assign sig_large = {larger[30:23] != '0, larger[22:0]};
  assign sig_small = {smaller[30:23] != '0, smaller[22:0]};

  // Align
  assign align_shift = (exp_diff > 8'd26) ? 5'd26 : exp_diff[4:0];
  assign aligned = {sig_small, {(FRAME_W - 1) {1'b0}}} >> align_shift;
  assign frame_small = {aligned[ALIGN_W-1-:FRAME_W-1], |aligned[ALIGN_W-FRAME_W:0]};
  assign frame_large = {sig_large, 3'b000};

  // Add
  assign effective_sub = sign_large ^ sign_small;
  assign sum = effective_sub ? ({1'b0, frame_large} - {1'b0, frame_small})
                             : ({1'b0, frame_large} + {1'b0, frame_small});

  logic                  valid_q;
  logic                  special_q;
  fp32_t                 special_result_q;
  fp_flags_t             special_flags_q;
  logic                  sign_q;
  logic                  zero_sign_q;
  logic      [      7:0] exp_q;
  logic      [SUM_W-1:0] sum_q;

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
    sign_q           <= sign_large;
    zero_sign_q      <= sign_large & ~effective_sub;
    exp_q            <= exp_large;
    sum_q            <= sum;
  end

  // ===========================================================================
  // Stage 2: normalize and round
  // ===========================================================================

  logic  [SHIFT_W-1:0] lead_zeros;
  logic                sum_zero;
  logic  [SHIFT_W-1:0] norm_shift;
  logic  [  SUM_W-1:0] norm_sig;
  logic  [  EXP_W-1:0] norm_exp;
  fp32_t               rounded;
  logic                overflow;
  logic                underflow;
  logic                inexact;

  sgb_fp_lzc #(
    .WIDTH  (SUM_W),
    .COUNT_W(SHIFT_W)
  ) u_lzc (
    .value_i(sum_q),
    .count_o(lead_zeros)
  );

  assign sum_zero   = (sum_q == '0);

  // Normalize no further than the smallest normal exponent
  assign norm_shift = ({3'b000, lead_zeros} > exp_q) ? exp_q[SHIFT_W-1:0] : lead_zeros;
  assign norm_sig   = sum_q << norm_shift;
  assign norm_exp   = EXP_W'(exp_q) + EXP_W'(1) - EXP_W'(norm_shift);

  sgb_fp_round #(
    .SIG_W(SUM_W),
    .EXP_W(EXP_W)
  ) u_round (
    .sign_i     (sign_q),
    .exp_i      (norm_exp),
    .sig_i      (norm_sig),
    .sticky_i   (1'b0),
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
    end else if (sum_zero) begin
      result_q <= {zero_sign_q, 31'd0};
      flags_q  <= '0;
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
