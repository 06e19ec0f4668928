// =============================================================================
// sgb_fp_fma_bf16.sv : fused BF16 by FP32 multiply-add, three stages
// =============================================================================

module sgb_fp_fma_bf16
  import sgb_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,
  input  logic      valid_i,
  input  bf16_t     a_i,
  input  fp32_t     b_i,
  input  fp32_t     c_i,
  output logic      valid_o,
  output fp32_t     result_o,
  output fp_flags_t flags_o
);

  `include "sgb_assert.svh"

  localparam int unsigned EXP_W = 11;
  localparam int unsigned SIG_A_W = 8;
  localparam int unsigned SIG_B_W = 24;
  localparam int SIG_C_W = 24;
  localparam int unsigned PROD_W = SIG_A_W + SIG_B_W;
  localparam int unsigned LZ_A_W = $clog2(SIG_A_W + 1);
  localparam int unsigned LZ_B_W = $clog2(SIG_B_W + 1);

  // Sum frame: bit 0 holds only the sticky of a shifted-out operand, the
  // product sits at bits 35:4 and the addend at most at bits 61:38. Bit 62
  // takes the carry.
  localparam int FRAME_W = 63;
  localparam int unsigned PROD_LSB = 4;
  localparam int ADDEND_MAX_LSB = 38;
  localparam int ALIGN_W = FRAME_W - 1 + SIG_C_W;
  localparam int unsigned ALIGN_SH_W = 6;
  localparam int unsigned LZ_W = $clog2(FRAME_W + 1);

  // Exponent offsets of the frame, from the operand formats and positions
  localparam int ADDEND_POS_OFFSET = 138;
  localparam int TOP_EXP_OFFSET = 99;

  // ===========================================================================
  // Stage 1: classify, multiply and align the addend
  // ===========================================================================

  logic      sign_prod;
  logic      sign_c;
  logic      nan_a;
  logic      nan_b;
  logic      nan_c;
  logic      snan_any;
  logic      inf_a;
  logic      inf_b;
  logic      inf_c;
  logic      zero_a;
  logic      zero_b;
  logic      zero_c;

  logic      special;
  fp32_t     special_result;
  fp_flags_t special_flags;

  assign sign_prod = a_i[15] ^ b_i[31];
  assign sign_c    = c_i[31];
  assign nan_a     = (a_i[14:7] == 8'hFF) && (a_i[6:0] != '0);
  assign nan_b     = (b_i[30:23] == 8'hFF) && (b_i[22:0] != '0);
  assign nan_c     = (c_i[30:23] == 8'hFF) && (c_i[22:0] != '0);
  assign snan_any  = (nan_a && !a_i[6]) || (nan_b && !b_i[22]) || (nan_c && !c_i[22]);
  assign inf_a     = (a_i[14:0] == 15'h7F80);
  assign inf_b     = (b_i[30:0] == 31'h7F80_0000);
  assign inf_c     = (c_i[30:0] == 31'h7F80_0000);
  assign zero_a    = (a_i[14:0] == '0);
  assign zero_b    = (b_i[30:0] == '0);
  assign zero_c    = (c_i[30:0] == '0);

  // Specials
  // An infinite product times zero raises invalid even when the addend is a
  // quiet NaN, as in the reference library.
  always_comb begin
    special        = 1'b1;
    special_result = FP_QNAN;
    special_flags  = '0;
    if (nan_a || nan_b) begin
      special_flags[4] = snan_any;
    end else if ((inf_a && zero_b) || (inf_b && zero_a)) begin
      special_flags[4] = 1'b1;
    end else if (inf_a || inf_b) begin
      if (nan_c) begin
        special_flags[4] = snan_any;
      end else if (inf_c && (sign_c != sign_prod)) begin
        special_flags[4] = 1'b1;
      end else begin
        special_result = {sign_prod, 31'h7F80_0000};
      end
    end else if (nan_c) begin
      special_flags[4] = snan_any;
    end else if (inf_c) begin
      special_result = c_i;
    end else if (zero_a || zero_b) begin
      special_result = zero_c ? {sign_prod & sign_c, 31'd0} : c_i;
    end else begin
      special = 1'b0;
    end
  end

  // Normalized significands
  logic [SIG_A_W-1:0] sig_a;
  logic [SIG_B_W-1:0] sig_b;
  logic [SIG_C_W-1:0] sig_c;
  logic [ LZ_A_W-1:0] lead_zeros_a;
  logic [ LZ_B_W-1:0] lead_zeros_b;
  logic [SIG_A_W-1:0] norm_a;
  logic [SIG_B_W-1:0] norm_b;
  logic [ PROD_W-1:0] product;

  assign sig_a = {a_i[14:7] != '0, a_i[6:0]};
  assign sig_b = {b_i[30:23] != '0, b_i[22:0]};
  assign sig_c = {c_i[30:23] != '0, c_i[22:0]};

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

  assign norm_a  = sig_a << lead_zeros_a;
  assign norm_b  = sig_b << lead_zeros_b;
  assign product = PROD_W'(norm_a) * PROD_W'(norm_b);

  // Exponents
  logic signed [     EXP_W-1:0] exp_a;
  logic signed [     EXP_W-1:0] exp_b;
  logic signed [     EXP_W-1:0] exp_c;
  logic signed [     EXP_W-1:0] exp_prod;
  logic signed [     EXP_W-1:0] addend_pos;
  logic signed [     EXP_W-1:0] align_right;
  logic                         addend_dominant;
  logic        [ALIGN_SH_W-1:0] align_shift;
  logic        [   ALIGN_W-1:0] aligned;
  logic        [   FRAME_W-1:0] frame_prod;
  logic        [   FRAME_W-1:0] frame_addend;
  logic signed [     EXP_W-1:0] exp_top;

  assign exp_a           = (a_i[14:7] == '0) ? EXP_W'(1) : EXP_W'(a_i[14:7]);
  assign exp_b           = (b_i[30:23] == '0) ? EXP_W'(1) : EXP_W'(b_i[30:23]);
  assign exp_c           = (c_i[30:23] == '0) ? EXP_W'(1) : EXP_W'(c_i[30:23]);
  assign exp_prod        = exp_a + exp_b - EXP_W'(lead_zeros_a) - EXP_W'(lead_zeros_b);

  // Addend position: its lowest bit lands at frame bit addend_pos
  assign addend_pos      = exp_c - exp_prod + EXP_W'(ADDEND_POS_OFFSET);
  assign addend_dominant = !zero_c && (addend_pos > EXP_W'(ADDEND_MAX_LSB));
  assign align_right     = EXP_W'(ADDEND_MAX_LSB) - addend_pos;

  // A far larger addend leaves only the product's sticky bit below it
  always_comb begin
    if (addend_dominant || zero_c) begin
      align_shift = '0;
    end else if (align_right > EXP_W'(ALIGN_W - SIG_C_W - 1)) begin
      align_shift = ALIGN_SH_W'(ALIGN_W - SIG_C_W - 1);
    end else begin
      align_shift = align_right[ALIGN_SH_W-1:0];
    end
  end

  assign aligned = {(zero_c ? SIG_C_W'(0) : sig_c), {(ALIGN_W - SIG_C_W) {1'b0}}} >> align_shift;

  always_comb begin
    frame_addend = {1'b0, aligned[ALIGN_W-1-:FRAME_W-2], |aligned[ALIGN_W-FRAME_W+1:0]};
    if (addend_dominant) begin
      frame_prod = FRAME_W'(1);
      exp_top    = exp_c + EXP_W'(1);
    end else begin
      frame_prod = FRAME_W'(product) << PROD_LSB;
      exp_top    = exp_prod - EXP_W'(TOP_EXP_OFFSET);
    end
  end

  logic                      valid_q;
  logic                      special_q;
  fp32_t                     special_result_q;
  fp_flags_t                 special_flags_q;
  logic                      sign_prod_q;
  logic                      sign_c_q;
  logic        [FRAME_W-1:0] frame_prod_q;
  logic        [FRAME_W-1:0] frame_addend_q;
  logic signed [  EXP_W-1:0] exp_top_q;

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
    sign_prod_q      <= sign_prod;
    sign_c_q         <= sign_c;
    frame_prod_q     <= frame_prod;
    frame_addend_q   <= frame_addend;
    exp_top_q        <= exp_top;
  end

  // ===========================================================================
  // Stage 2: add or subtract magnitudes, find the normalizing shift
  // ===========================================================================

  logic               effective_sub;
  logic [  FRAME_W:0] diff_prod;
  logic [FRAME_W-1:0] diff_addend;
  logic [FRAME_W-1:0] magnitude;
  logic               sign_sum;
  logic [   LZ_W-1:0] lead_zeros;
  logic               sum_zero;

  assign effective_sub = sign_prod_q ^ sign_c_q;
  assign diff_prod     = {1'b0, frame_prod_q} - {1'b0, frame_addend_q};
  assign diff_addend   = frame_addend_q - frame_prod_q;

  always_comb begin
    if (!effective_sub) begin
      magnitude = frame_prod_q + frame_addend_q;
      sign_sum  = sign_prod_q;
    end else if (!diff_prod[FRAME_W]) begin
      magnitude = diff_prod[FRAME_W-1:0];
      sign_sum  = sign_prod_q;
    end else begin
      magnitude = diff_addend;
      sign_sum  = sign_c_q;
    end
  end

  sgb_fp_lzc #(
    .WIDTH  (FRAME_W),
    .COUNT_W(LZ_W)
  ) u_lzc_sum (
    .value_i(magnitude),
    .count_o(lead_zeros)
  );

  assign sum_zero = (magnitude == '0);

  // Shift left to normalize, but no further than the smallest normal
  // exponent. A negative shift denormalizes to the right.
  logic signed [EXP_W-1:0] lead_zeros_s;
  logic signed [EXP_W-1:0] shift;
  logic        [ LZ_W-1:0] shift_amount;
  logic        [EXP_W-1:0] norm_exp;

  assign lead_zeros_s = EXP_W'(lead_zeros);
  assign shift = (lead_zeros_s < exp_top_q - EXP_W'(1)) ? lead_zeros_s : exp_top_q - EXP_W'(1);

  always_comb begin
    if (shift >= 0) begin
      shift_amount = shift[LZ_W-1:0];
      norm_exp     = EXP_W'(exp_top_q - shift);
    end else if (shift < -$signed(EXP_W'(FRAME_W))) begin
      shift_amount = LZ_W'(FRAME_W);
      norm_exp     = EXP_W'(1);
    end else begin
      shift_amount = LZ_W'(-shift);
      norm_exp     = EXP_W'(1);
    end
  end

  logic                    valid_sum_q;
  logic                    special_sum_q;
  fp32_t                   special_result_sum_q;
  fp_flags_t               special_flags_sum_q;
  logic                    sign_sum_q;
  logic                    sum_zero_q;
  logic      [FRAME_W-1:0] magnitude_q;
  logic                    shift_left_q;
  logic      [   LZ_W-1:0] shift_amount_q;
  logic      [  EXP_W-1:0] norm_exp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_sum_q <= 1'b0;
    end else begin
      valid_sum_q <= valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    special_sum_q        <= special_q;
    special_result_sum_q <= special_result_q;
    special_flags_sum_q  <= special_flags_q;
    sign_sum_q           <= sign_sum;
    sum_zero_q           <= sum_zero;
    magnitude_q          <= magnitude;
    shift_left_q         <= (shift >= 0);
    shift_amount_q       <= shift_amount;
    norm_exp_q           <= norm_exp;
  end

  // ===========================================================================
  // Stage 3: normalize, denormalize and round
  // ===========================================================================

  logic  [2*FRAME_W-1:0] right_shifted;
  logic  [  FRAME_W-1:0] norm_sig;
  logic                  norm_sticky;
  fp32_t                 rounded;
  logic                  overflow;
  logic                  underflow;
  logic                  inexact;

  assign right_shifted = {magnitude_q, {FRAME_W{1'b0}}} >> shift_amount_q;

  always_comb begin
    if (shift_left_q) begin
      norm_sig    = magnitude_q << shift_amount_q;
      norm_sticky = 1'b0;
    end else begin
      norm_sig    = right_shifted[2*FRAME_W-1-:FRAME_W];
      norm_sticky = |right_shifted[FRAME_W-1:0];
    end
  end

  sgb_fp_round #(
    .SIG_W(FRAME_W),
    .EXP_W(EXP_W)
  ) u_round (
    .sign_i     (sign_sum_q),
    .exp_i      (norm_exp_q),
    .sig_i      (norm_sig),
    .sticky_i   (norm_sticky),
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
      valid_out_q <= valid_sum_q;
    end
  end

  // Exact cancellation gives +0 under round to nearest
  always_ff @(posedge clk_i) begin
    if (special_sum_q) begin
      result_q <= special_result_sum_q;
      flags_q  <= special_flags_sum_q;
    end else if (sum_zero_q) begin
      result_q <= '0;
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

  `SGB_ASSERT_FP_RESULT(3)

endmodule
