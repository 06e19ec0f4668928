// =============================================================================
// sgb_reset_sync.sv : reset release synchronizer
// =============================================================================

module sgb_reset_sync (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no,
  output logic active_o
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
  // Copy for the port readies
  // ===========================================================================

  // The readies of the input ports take this copy of the last stage, so that
  // the reset tree reaches only reset pins. The copy is held inverted because
  // synthesis merges an equal flop into the last stage.
  logic idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= !sync_q[0];
    end
  end

  assign active_o = !idle_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(release_after_two_cycles, rst_no |-> $past(sync_q[0]))
  `SGB_ASSERT_KNOWN(rst_known, rst_no)
  `SGB_ASSERT_ALWAYS(active_is_release, active_o == rst_no)

endmodule
