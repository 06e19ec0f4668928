// =============================================================================
// sgb_field_lane.sv : one message field, extraction and conversion
// =============================================================================

module sgb_field_lane
  import sgb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Field bytes, launched in the beat that completes the field
  input  logic                       launch_i,
  input  logic        [2*DATA_W-1:0] window_i,
  input  logic        [         3:0] start_i,
  input  logic                       size8_i,
  input  logic                       big_endian_i,
  input  field_kind_e                kind_i,
  input  logic        [         5:0] frac_i,
  output logic        [SYMBOL_W-1:0] raw_o,

  // Value two cycles after the launch, held until the next one
  output fp32_t value_o
);

  `include "sgb_assert.svh"

  localparam int unsigned WINDOW_BYTES = 2 * KEEP_W;

  // ===========================================================================
  // Byte selection and order
  // ===========================================================================

  logic [KEEP_W-1:0][7:0] field_bytes;
  logic [      63:0]      ordered;

  always_comb begin
    for (int unsigned i = 0; i < KEEP_W; i++) begin
      field_bytes[i] = '0;
      for (int unsigned j = 0; j < WINDOW_BYTES; j++) begin
        if (32'(start_i) + i == j) begin
          field_bytes[i] = window_i[8*j+:8];
        end
      end
    end
  end

  always_comb begin
    if (size8_i && big_endian_i) begin
      ordered = {
        field_bytes[0],
        field_bytes[1],
        field_bytes[2],
        field_bytes[3],
        field_bytes[4],
        field_bytes[5],
        field_bytes[6],
        field_bytes[7]
      };
    end else if (size8_i) begin
      ordered = field_bytes;
    end else if (big_endian_i) begin
      ordered = {32'd0, field_bytes[0], field_bytes[1], field_bytes[2], field_bytes[3]};
    end else begin
      ordered = {32'd0, field_bytes[3], field_bytes[2], field_bytes[1], field_bytes[0]};
    end
  end

  assign raw_o = ordered[SYMBOL_W-1:0];

  // ===========================================================================
  // Conversion
  // ===========================================================================

  logic  convert;
  logic  converted_valid;
  fp32_t converted;

  assign convert = launch_i && (kind_i != FIELD_RAW);

  sgb_fp_from_fixed u_from_fixed (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (convert),
    .value_i (ordered),
    .signed_i(kind_i == FIELD_SIGNED),
    .wide_i  (size8_i),
    .frac_i  (frac_i),
    .valid_o (converted_valid),
    .result_o(converted)
  );

  // Raw FP32 values take the converter's two cycles
  logic  raw_valid_q;
  logic  raw_valid_d2_q;
  fp32_t raw_q;
  fp32_t raw_d2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_valid_q    <= 1'b0;
      raw_valid_d2_q <= 1'b0;
    end else begin
      raw_valid_q    <= launch_i && (kind_i == FIELD_RAW);
      raw_valid_d2_q <= raw_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    raw_q    <= ordered[FP_W-1:0];
    raw_d2_q <= raw_q;
  end

  // ===========================================================================
  // Held value
  // ===========================================================================

  fp32_t value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= '0;
    end else if (converted_valid) begin
      value_q <= converted;
    end else if (raw_valid_d2_q) begin
      value_q <= raw_d2_q;
    end
  end

  always_comb begin
    if (converted_valid) begin
      value_o = converted;
    end else if (raw_valid_d2_q) begin
      value_o = raw_d2_q;
    end else begin
      value_o = value_q;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT_KNOWN(a_launch_known, launch_i)
  `SGB_ASSERT(a_one_result, !(converted_valid && raw_valid_d2_q))
  `SGB_ASSERT(a_field_in_window, launch_i |-> (32'(start_i) + (size8_i ? 8 : 4) <= WINDOW_BYTES))

endmodule
