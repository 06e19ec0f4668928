// =============================================================================
// sgb_context_faults.sv : fault entry pick, one per cycle
// =============================================================================

module sgb_context_faults
  import sgb_pkg::*;
#(
  parameter int unsigned PORTS = 5
) (
  input logic clk_i,
  input logic rst_ni,

  input  fault_t [PORTS-1:0] event_i,
  output fault_t             fault_o
);

  `include "sgb_assert.svh"

  fault_t             pick;
  logic               pick_ue;
  logic   [PORTS-1:0] event_valid;

  for (genvar p = 0; p < PORTS; p++) begin : g_valid
    assign event_valid[p] = event_i[p].valid;
  end

  // One entry per cycle: an uncorrectable event before a correctable one,
  // then the lowest port. The other events of the cycle are counted only.
  always_comb begin
    pick    = '0;
    pick_ue = 1'b0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (event_i[p].valid && event_i[p].code != FAULT_ECC_CORRECTED && !pick_ue) begin
        pick    = event_i[p];
        pick_ue = 1'b1;
      end
    end
    if (!pick_ue) begin
      for (int unsigned p = PORTS; p > 0; p--) begin
        if (event_i[p-1].valid) begin
          pick = event_i[p-1];
        end
      end
    end
  end

  fault_t fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
    end else begin
      fault_q <= pick;
    end
  end

  assign fault_o = fault_q;

  `SGB_ASSERT(entry_when_event, event_valid != '0 |=> fault_q.valid)

endmodule
