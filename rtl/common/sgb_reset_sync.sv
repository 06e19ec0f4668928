// =============================================================================
// sgb_reset_sync.sv : reset release synchronizer
// =============================================================================

module sgb_reset_sync (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  `include "sgb_assert.svh"

  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(release_after_two_cycles, rst_no |-> $past(sync_q[0]))
  `SGB_ASSERT_KNOWN(rst_known, rst_no)

endmodule
