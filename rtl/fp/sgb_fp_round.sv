// =============================================================================
// sgb_fp_round.sv : FP32 round to nearest even and pack
// =============================================================================

module sgb_fp_round
  import sgb_pkg::*;
#(
  parameter int unsigned SIG_W = 28,
  parameter int unsigned EXP_W = 11
) (
  input  logic              sign_i,
  input  logic  [EXP_W-1:0] exp_i,
  input  logic  [SIG_W-1:0] sig_i,
  input  logic              sticky_i,
  output fp32_t             result_o,
  output logic              overflow_o,
  output logic              underflow_o,
  output logic              inexact_o
);

  localparam int unsigned MANT_W = 24;
  localparam int unsigned PACKED_W = EXP_W + MANT_W - 1;
  localparam int unsigned EXP_MAX = 255;

  // The value is sig_i with its hidden bit in the top position, scaled by
  // exp_i (biased, at least 1). A clear hidden bit means a subnormal result,
  // which the caller only forms with exp_i equal to 1.

  logic [  MANT_W-1:0] mantissa;
  logic                round_bit;
  logic                rest;
  logic                round_up;
  logic [PACKED_W-1:0] packed_value;
  logic [   EXP_W-1:0] exp_field;
  logic                tiny;

  assign mantissa = sig_i[SIG_W-1-:MANT_W];
  assign round_bit = sig_i[SIG_W-1-MANT_W];
  assign rest = (|sig_i[SIG_W-2-MANT_W:0]) | sticky_i;
  assign round_up = round_bit & (rest | mantissa[0]);
  assign inexact_o = round_bit | rest | overflow_o;

  // Rounding carry
  // The hidden bit is folded into the exponent field, so a mantissa carry or
  // a subnormal that rounds up moves to the next binade by the increment.
  assign packed_value = {exp_i - EXP_W'(!mantissa[MANT_W-1]), mantissa[MANT_W-2:0]}
                      + PACKED_W'(round_up);
  assign exp_field = packed_value[PACKED_W-1-:EXP_W];
  assign overflow_o = (exp_field >= EXP_W'(EXP_MAX));

  always_comb begin
    if (overflow_o) begin
      result_o = {sign_i, 8'hFF, 23'd0};
    end else begin
      result_o = {sign_i, packed_value[FP_W-2:0]};
    end
  end

  // Tininess after rounding
  // A value just below the smallest normal is not tiny when rounding at full
  // precision would carry it up to the smallest normal.
  assign tiny = (exp_i == EXP_W'(1)) && !sig_i[SIG_W-1]
             && !(sig_i[SIG_W-2] && (&sig_i[SIG_W-2-:MANT_W]) && sig_i[SIG_W-2-MANT_W]);

  assign underflow_o = tiny & inexact_o;

endmodule
