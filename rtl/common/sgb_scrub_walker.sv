// =============================================================================
// sgb_scrub_walker.sv : background scrub address sequencer
// =============================================================================

module sgb_scrub_walker #(
  parameter  int unsigned DEPTH  = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  input  sgb_pkg::scrub_cfg_t              cfg_i,
  input  logic                             idle_i,
  output logic                             req_o,
  output logic                [ADDR_W-1:0] addr_o,
  output logic                             wrap_o
);

  `include "sgb_assert.svh"

  localparam int unsigned INTERVAL_W = sgb_pkg::SCRUB_INTERVAL_W;
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  logic [INTERVAL_W-1:0] wait_q;
  logic                  due_q;
  logic [    ADDR_W-1:0] addr_q;
  logic                  interval_elapsed;

  // The due flag is set one cycle ahead, so reads are exactly interval cycles
  // apart on an idle port. An interval of 0 or 1 reads on every idle cycle.
  assign interval_elapsed = ({1'b0, wait_q} + (INTERVAL_W + 1)'(2)) >= {1'b0, cfg_i.interval};

  assign req_o            = cfg_i.enable && due_q && idle_i;
  assign addr_o           = addr_q;
  assign wrap_o           = req_o && (addr_q == LAST_ADDR);

  // ===========================================================================
  // Interval and address
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      due_q  <= 1'b0;
      addr_q <= '0;
    end else if (!cfg_i.enable) begin
      wait_q <= '0;
      due_q  <= 1'b0;
    end else if (req_o) begin
      wait_q <= '0;
      due_q  <= cfg_i.interval <= INTERVAL_W'(1);
      addr_q <= (addr_q == LAST_ADDR) ? '0 : addr_q + 1'b1;
    end else if (!due_q) begin
      if (interval_elapsed) begin
        due_q <= 1'b1;
      end else begin
        wait_q <= wait_q + INTERVAL_W'(1);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(request_only_when_idle, req_o |-> idle_i)
  `SGB_ASSERT(request_only_when_enabled, req_o |-> cfg_i.enable)
  `SGB_ASSERT(wrap_at_last_address, wrap_o |-> (addr_q == LAST_ADDR) && req_o)
  if (DEPTH != (1 << ADDR_W)) begin : g_range_check
    `SGB_ASSERT(address_in_range, addr_q <= LAST_ADDR)
  end
  `SGB_ASSERT_KNOWN(idle_known, idle_i)

endmodule
