// =============================================================================
// sgb_ram_1r1w_macro.sv : two-port RAM tiled from ASAP7 register files
// =============================================================================

module sgb_ram_1r1w_macro
  import sgb_ram_pkg::*;
#(
  parameter  int unsigned WIDTH  = 128,
  parameter  int unsigned DEPTH  = 256,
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

  // ===========================================================================
  // Macro shape
  // ===========================================================================

  localparam ram_shape_e SHAPE = best_shape(
    SHAPE_FAKEREGFILE_128X64, SHAPE_FAKEREGFILE_32X46, WIDTH, DEPTH
  );
  localparam int unsigned TILE_D = shape_depth(SHAPE);
  localparam int unsigned TILE_W = shape_width(SHAPE);
  localparam int unsigned ROWS = tile_rows(SHAPE, DEPTH);
  localparam int unsigned COLS = tile_cols(SHAPE, WIDTH);
  localparam int unsigned LOW_W = $clog2(TILE_D);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_W = COLS * TILE_W;

  // ===========================================================================
  // Address split
  // ===========================================================================

  logic [   ROW_W-1:0] write_row;
  logic [   ROW_W-1:0] read_row;
  logic [PADDED_W-1:0] wdata_padded;

  assign wdata_padded = PADDED_W'(wdata_i);

  if (ROWS > 1) begin : g_row
    assign write_row = ROW_W'(waddr_i >> LOW_W);
    assign read_row  = ROW_W'(raddr_i >> LOW_W);
  end else begin : g_single_row
    assign write_row = '0;
    assign read_row  = '0;
  end

  // ===========================================================================
  // Tiles
  // ===========================================================================

  logic [ROWS-1:0][PADDED_W-1:0] row_rdata;

  for (genvar r = 0; r < ROWS; r++) begin : g_rows
    for (genvar c = 0; c < COLS; c++) begin : g_cols
      sgb_ram_1r1w_tile #(
        .SHAPE(SHAPE)
      ) u_tile (
        .clk_i  (clk_i),
        .we_i   (we_i && (write_row == ROW_W'(r))),
        .waddr_i(LOW_W'(waddr_i)),
        .wdata_i(wdata_padded[c*TILE_W+:TILE_W]),
        .re_i   (re_i && (read_row == ROW_W'(r))),
        .raddr_i(LOW_W'(raddr_i)),
        .rdata_o(row_rdata[r][c*TILE_W+:TILE_W])
      );
    end
  end

  // ===========================================================================
  // Read select and hold
  // ===========================================================================

  sgb_ram_read_hold #(
    .WIDTH     (WIDTH),
    .ROWS      (ROWS),
    .ROW_DATA_W(PADDED_W)
  ) u_read_hold (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .read_i     (re_i),
    .row_i      (read_row),
    .row_rdata_i(row_rdata),
    .rdata_o    (rdata_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT_ALWAYS(write_row_in_range, (we_i === 1'b1) |-> (32'(write_row) < ROWS))
  `SGB_ASSERT_ALWAYS(read_row_in_range, (re_i === 1'b1) |-> (32'(read_row) < ROWS))

endmodule
