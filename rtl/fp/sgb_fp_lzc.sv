// =============================================================================
// sgb_fp_lzc.sv : leading-zero counter
// =============================================================================

module sgb_fp_lzc #(
  parameter int unsigned WIDTH   = 32,
  parameter int unsigned COUNT_W = $clog2(WIDTH + 1)
) (
  input  logic [  WIDTH-1:0] value_i,
  output logic [COUNT_W-1:0] count_o
);

  // Count equals WIDTH for an all-zero input
  always_comb begin
    count_o = COUNT_W'(WIDTH);
    for (int unsigned i = 0; i < WIDTH; i++) begin
      if (value_i[i]) begin
        count_o = COUNT_W'(WIDTH - 1 - i);
      end
    end
  end

endmodule
