// =============================================================================
// sgb_feature_lane.sv : one shared feature arithmetic lane
// =============================================================================

module sgb_feature_lane
  import sgb_pkg::*;
  import sgb_feature_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic                                      valid_i,
  input logic          [     PASS_W-1:0]           pass_i,
  input feature_ctrl_t                             program_i,
  input logic          [     FIELDS-1:0][FP_W-1:0] field_i,
  input logic          [     FIELDS-1:0]           field_missing_i,
  input logic          [STATE_WORDS-1:0][FP_W-1:0] word_i,
  input logic          [STATE_WORDS-1:0]           word_missing_i,

  output logic               valid_o,
  output logic  [PASS_W-1:0] pass_o,
  output fp32_t              value_o,
  output logic               missing_o
);

  `include "sgb_assert.svh"

  localparam int unsigned DELAY = 2;

  // ===========================================================================
  // Operands
  // ===========================================================================

  feature_op_e op;
  fp32_t       a_value;
  fp32_t       b_value;
  logic        a_missing;
  logic        b_missing;
  logic        missing;
  logic        a_lt_b;
  fp32_t       direct;

  assign op = program_i.op;

  // Operand A past 31 never reaches the arithmetic. Copies of an after word
  // are filled in later by the feature registers.
  always_comb begin
    a_value   = '0;
    a_missing = 1'b1;
    if (program_i.a < 6'd16) begin
      a_value   = field_i[program_i.a[3:0]];
      a_missing = field_missing_i[program_i.a[3:0]];
    end else if (program_i.a < 6'd32) begin
      a_value   = word_i[program_i.a[3:0]];
      a_missing = word_missing_i[program_i.a[3:0]];
    end
  end

  always_comb begin
    if (program_i.b < 5'd16) begin
      b_value   = field_i[program_i.b[3:0]];
      b_missing = field_missing_i[program_i.b[3:0]];
    end else begin
      b_value   = word_i[program_i.b[3:0]];
      b_missing = word_missing_i[program_i.b[3:0]];
    end
  end

  sgb_fp_lt_total u_compare (
    .a_i (a_value),
    .b_i (b_value),
    .lt_o(a_lt_b)
  );

  // Equal encodings make either choice the same, so max needs no second compare
  always_comb begin
    unique case (op)
      FEAT_COPY: begin
        direct  = a_value;
        missing = a_missing;
      end
      FEAT_DELTA, FEAT_IMBALANCE: begin
        direct  = '0;
        missing = a_missing || b_missing;
      end
      FEAT_MIN: begin
        direct  = a_lt_b ? a_value : b_value;
        missing = a_missing || b_missing;
      end
      FEAT_MAX: begin
        direct  = a_lt_b ? b_value : a_value;
        missing = a_missing || b_missing;
      end
      default: begin
        direct  = '0;
        missing = 1'b1;
      end
    endcase
  end

  // ===========================================================================
  // Arithmetic
  // ===========================================================================

  logic      difference_valid;
  fp32_t     difference;
  fp_flags_t difference_flags;
  logic      total_valid;
  fp32_t     total;
  fp_flags_t total_flags;

  sgb_fp_add u_difference (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (valid_i),
    .a_i     (a_value),
    .b_i     (b_value),
    .sub_i   (1'b1),
    .valid_o (difference_valid),
    .result_o(difference),
    .flags_o (difference_flags)
  );

  sgb_fp_add u_total (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (valid_i),
    .a_i     (a_value),
    .b_i     (b_value),
    .sub_i   (1'b0),
    .valid_o (total_valid),
    .result_o(total),
    .flags_o (total_flags)
  );

  // ===========================================================================
  // Alignment with the adders
  // ===========================================================================

  logic        [DELAY-1:0]             valid_q;
  logic        [DELAY-1:0][PASS_W-1:0] pass_q;
  feature_op_e [DELAY-1:0]             op_q;
  logic        [DELAY-1:0]             missing_q;
  fp32_t       [DELAY-1:0]             direct_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DELAY-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    pass_q    <= {pass_q[DELAY-2:0], pass_i};
    op_q      <= {op_q[DELAY-2:0], op};
    missing_q <= {missing_q[DELAY-2:0], missing};
    direct_q  <= {direct_q[DELAY-2:0], direct};
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  logic  [7:0] total_exponent;
  logic        total_unusable;
  fp32_t       scaled;
  logic        scaled_in_range;

  assign total_exponent = total[30:23];
  assign total_unusable = (total_exponent == 8'h00) || (total_exponent == 8'hFF);

  sgb_feature_scale u_scale (
    .value_i   (difference),
    .exponent_i(total_unusable ? 8'd127 : total_exponent),
    .result_o  (scaled),
    .in_range_o(scaled_in_range)
  );

  always_comb begin
    value_o   = direct_q[DELAY-1];
    missing_o = missing_q[DELAY-1];
    unique case (op_q[DELAY-1])
      FEAT_DELTA: value_o = difference;
      FEAT_IMBALANCE: begin
        value_o   = scaled;
        missing_o = missing_q[DELAY-1] || total_unusable;
      end
      default:    ;
    endcase
    if (missing_o) begin
      value_o = '0;
    end
  end

  assign valid_o = valid_q[DELAY-1];
  assign pass_o  = pass_q[DELAY-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(difference_aligned, difference_valid == valid_q[DELAY-1])
  `SGB_ASSERT(total_aligned, total_valid == valid_q[DELAY-1])
  `SGB_ASSERT(missing_is_zero, valid_o && missing_o |-> (value_o == '0))
  `SGB_ASSERT(
    scaled_product_normal,
    valid_q[DELAY-1] && (op_q[DELAY-1] == FEAT_IMBALANCE) && !total_unusable |-> scaled_in_range)
  `SGB_ASSERT_KNOWN(valid_known, valid_i)

  logic unused_flags;
  assign unused_flags = ^{difference_flags, total_flags, total[31], total[22:0]};

endmodule
