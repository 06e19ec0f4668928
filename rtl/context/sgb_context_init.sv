// =============================================================================
// sgb_context_init.sv : row counter of an array initialization
// =============================================================================

module sgb_context_init #(
  parameter  int unsigned DEPTH   = 1024,
  localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  output logic [INDEX_W-1:0] index_o,
  output logic               done_o
);

  `include "sgb_assert.svh"

  logic [INDEX_W-1:0] index_q;
  logic               done_q;

  // One row per cycle from reset, row 0 first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q  <= 1'b0;
      index_q <= '0;
    end else if (!done_q) begin
      index_q <= index_q + 1'b1;
      if (index_q == INDEX_W'(DEPTH - 1)) begin
        done_q <= 1'b1;
      end
    end
  end

  assign index_o = index_q;
  assign done_o  = done_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(done_held, done_q |=> done_q)
  `SGB_ASSERT(index_in_range, !done_q |-> 32'(index_q) < DEPTH)

endmodule
