// =============================================================================
// sgb_fp_lt_total.sv : FP32 strict total-order comparison
// =============================================================================

module sgb_fp_lt_total
  import sgb_pkg::*;
(
  input  fp32_t a_i,
  input  fp32_t b_i,
  output logic  lt_o
);

  // Sign and magnitude order: negative values, NaNs included, reverse the
  // magnitude comparison, and -0 sits below +0.
  logic mag_lt;
  logic mag_gt;

  assign mag_lt = (a_i[30:0] < b_i[30:0]);
  assign mag_gt = (a_i[30:0] > b_i[30:0]);

  always_comb begin
    if (a_i[31] != b_i[31]) begin
      lt_o = a_i[31];
    end else if (a_i[31]) begin
      lt_o = mag_gt;
    end else begin
      lt_o = mag_lt;
    end
  end

endmodule
