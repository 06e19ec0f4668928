// =============================================================================
// sgb_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module sgb_ram_1r1w
  import sgb_ram_pkg::*;
#(
  parameter  int unsigned WIDTH  = 32,
  parameter  int unsigned DEPTH  = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  input logic              we_i,
  input logic [ADDR_W-1:0] waddr_i,
  input logic [ WIDTH-1:0] wdata_i,

  input  logic              re_i,
  input  logic [ADDR_W-1:0] raddr_i,
  output logic [ WIDTH-1:0] rdata_o
);

  `include "sgb_assert.svh"

  localparam bit USE_MACRO = use_macro(WIDTH, DEPTH);

  if (USE_MACRO) begin : g_macro

    sgb_ram_1r1w_macro #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
    ) u_macro (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata_o)
    );

  end else begin : g_flops

    // The flop view holds only data, so its reset goes unused
    logic unused_reset;
    assign unused_reset = rst_ni;

    // The flow takes flop arrays of at most FLOP_LIMIT_BITS, so a wide and shallow
    // array (the evaluation queue) is stored as column slices of that size.
    localparam int unsigned SLICE_W = (FLOP_LIMIT_BITS / DEPTH > 0) ? FLOP_LIMIT_BITS / DEPTH : 1;
    localparam int unsigned SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;

    for (genvar s = 0; s < SLICES; s++) begin : g_slice
      localparam int unsigned LOW = s * SLICE_W;
      localparam int unsigned BITS = (WIDTH - LOW < SLICE_W) ? WIDTH - LOW : SLICE_W;

      logic [BITS-1:0] mem_q   [DEPTH];
      logic [BITS-1:0] rdata_q;

      always @(posedge clk_i) begin
        if (we_i) begin
          mem_q[waddr_i] <= wdata_i[LOW+:BITS];
        end
      end

      // Nonblocking update, so a read of the address being written gets the old word
      always_ff @(posedge clk_i) begin
        if (re_i) begin
          rdata_q <= mem_q[raddr_i];
        end
      end

      assign rdata_o[LOW+:BITS] = rdata_q;

`ifndef SYNTHESIS
      initial begin
        for (int unsigned i = 0; i < DEPTH; i++) begin
          for (int unsigned b = 0; b < BITS; b++) begin
            mem_q[i][b] = 1'($urandom);
          end
        end
      end
`endif
    end

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // These hold in reset too, from the second clock edge on. A read and a write
  // of one address in the same cycle are allowed, and the read returns the old
  // word.
  `SGB_ASSERT_ALWAYS(enables_known, !$isunknown({we_i, re_i}))
  `SGB_ASSERT_ALWAYS(write_address_known, (we_i === 1'b1) |-> !$isunknown(waddr_i))
  `SGB_ASSERT_ALWAYS(read_address_known, (re_i === 1'b1) |-> !$isunknown(raddr_i))
  `SGB_ASSERT_ALWAYS(write_address_in_range, (we_i === 1'b1) |-> (32'(waddr_i) < DEPTH))
  `SGB_ASSERT_ALWAYS(read_address_in_range, (re_i === 1'b1) |-> (32'(raddr_i) < DEPTH))
  `SGB_ASSERT_ALWAYS(write_data_known, (we_i === 1'b1) |-> !$isunknown(wdata_i))

endmodule
