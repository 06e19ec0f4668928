// =============================================================================
// sgb_context_faults.sv : fault merge, one per cycle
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

  fault_t [PORTS-1:0] pend_q;
  logic   [PORTS-1:0] grant;

  // Lowest port first. A source that finds its register still full drops the
  // new fault, which only a burst of errors in one array within a few cycles can do.
  always_comb begin
    grant = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (pend_q[p].valid && grant == '0) begin
        grant[p] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q  <= '0;
      fault_o <= '0;
    end else begin
      fault_o <= '0;
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (grant[p]) begin
          fault_o <= pend_q[p];
        end
        if (event_i[p].valid && (!pend_q[p].valid || grant[p])) begin
          pend_q[p] <= event_i[p];
        end else if (grant[p]) begin
          pend_q[p] <= '0;
        end
      end
    end
  end

  `SGB_ASSERT(one_grant, $onehot0(grant))

endmodule
