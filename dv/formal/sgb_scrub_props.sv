// =============================================================================
// sgb_scrub_props.sv : address order and visit bound of sgb_scrub_walker
// =============================================================================

module sgb_scrub_props
  import sgb_pkg::*;
#(
  parameter  int unsigned DEPTH        = 5,
  parameter  int unsigned INTERVAL_MAX = 4,
  parameter  int unsigned IDLE_GAP     = 3,
  localparam int unsigned ADDR_W       = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  input scrub_cfg_t              cfg_i,
  input logic                    idle_i,
  input logic                    req_o,
  input logic       [ADDR_W-1:0] addr_o,
  input logic                    wrap_o,

  // Free choice, left open in the proof
  input logic [ADDR_W-1:0] watch_addr_i
);

  `include "sgb_formal.svh"

`SGB_FORMAL_START

  // A read is due at most INTERVAL_MAX cycles after the one before and waits
  // at most IDLE_GAP - 1 cycles for the port. The proof finds the bound tight.
  localparam int unsigned VISIT_BOUND = DEPTH * (INTERVAL_MAX + IDLE_GAP - 1);
  localparam int unsigned SINCE_W = $clog2(VISIT_BOUND + 1);
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic [$clog2(IDLE_GAP+1)-1:0] busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else if (idle_i) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_q + 1'b1;
    end
  end

  `SGB_ENV(env_interval_max, 32'(cfg_i.interval) <= INTERVAL_MAX)
  `SGB_ENV(env_idle_gap, idle_i || (32'(busy_q) < IDLE_GAP - 1))

  // ===========================================================================
  // Watched address
  // ===========================================================================

  // Chosen in reset and kept, so the bound is proved for any one address
  logic [ADDR_W-1:0] watch_addr;
  logic [ADDR_W-1:0] watched_q;

`ifdef FORMAL
  assign watch_addr = watch_addr_i;
`else
  always_ff @(posedge clk_i) watch_addr <= ADDR_W'($urandom_range(0, DEPTH - 1));
`endif

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watched_q <= watch_addr;
    end
  end

  `SGB_ENV(env_watched_in_range, 32'(watched_q) < DEPTH)

  // ===========================================================================
  // Order and visit models
  // ===========================================================================

  logic [ ADDR_W-1:0] next_q;
  logic [SINCE_W-1:0] since_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q  <= '0;
      since_q <= '0;
    end else begin
      if (req_o) begin
        next_q <= (next_q == LAST_ADDR) ? '0 : next_q + 1'b1;
      end
      if (!cfg_i.enable || (req_o && (addr_o == watched_q))) begin
        since_q <= '0;
      end else if (32'(since_q) < VISIT_BOUND) begin
        since_q <= since_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  `SGB_PROVE(address_in_order, !req_o || (addr_o == next_q))
  `SGB_PROVE(wrap_exact, wrap_o == (req_o && (addr_o == LAST_ADDR)))
  `SGB_PROVE(read_when_allowed, !req_o || (idle_i && cfg_i.enable))
  `SGB_PROVE(visit_bound, 32'(since_q) < VISIT_BOUND)

endmodule

bind sgb_scrub_walker sgb_scrub_props #(
  .DEPTH(DEPTH)
) u_scrub_props (
  .watch_addr_i(),
  .*
);
