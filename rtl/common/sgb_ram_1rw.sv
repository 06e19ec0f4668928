// =============================================================================
// sgb_ram_1rw.sv : single-port RAM wrapper
// =============================================================================

module sgb_ram_1rw
  import sgb_ram_pkg::*;
#(
  parameter  int unsigned WIDTH  = 32,
  parameter  int unsigned DEPTH  = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              req_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [ WIDTH-1:0] wdata_i,
  output logic [ WIDTH-1:0] rdata_o
);

  `include "sgb_assert.svh"

  localparam bit USE_MACRO = use_macro(WIDTH, DEPTH);

  if (USE_MACRO) begin : g_macro

    sgb_ram_1rw_macro #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
    ) u_macro (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req_i),
      .we_i   (we_i),
      .addr_i (addr_i),
      .wdata_i(wdata_i),
      .rdata_o(rdata_o)
    );

  end else begin : g_flops

    // The flop view holds only data, so its reset goes unused
    logic unused_reset;
    assign unused_reset = rst_ni;

    logic [WIDTH-1:0] mem_q   [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

`ifndef SYNTHESIS
    // Random start content, because the design must never rely on it
    initial begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        for (int unsigned b = 0; b < WIDTH; b++) begin
          mem_q[i][b] = 1'($urandom);
        end
      end
    end
`endif

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // These hold in reset too, from the second clock edge on. One port reads or
  // writes, never both, by the single write enable.
  `SGB_ASSERT_ALWAYS(request_known, !$isunknown(req_i))
  `SGB_ASSERT_ALWAYS(access_known, (req_i === 1'b1) |-> !$isunknown({we_i, addr_i}))
  `SGB_ASSERT_ALWAYS(address_in_range, (req_i === 1'b1) |-> (32'(addr_i) < DEPTH))
  `SGB_ASSERT_ALWAYS(write_data_known, (req_i === 1'b1) && (we_i === 1'b1) |-> !$isunknown(wdata_i))

endmodule
