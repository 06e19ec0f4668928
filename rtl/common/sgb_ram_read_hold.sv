// =============================================================================
// sgb_ram_read_hold.sv : row select and hold of a tiled RAM read
// =============================================================================

module sgb_ram_read_hold #(
  parameter  int unsigned WIDTH      = 128,
  parameter  int unsigned ROWS       = 1,
  parameter  int unsigned ROW_DATA_W = 128,
  localparam int unsigned ROW_W      = (ROWS > 1) ? $clog2(ROWS) : 1
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic                             read_i,
  input  logic [ROW_W-1:0]                 row_i,
  input  logic [ ROWS-1:0][ROW_DATA_W-1:0] row_rdata_i,
  output logic [WIDTH-1:0]                 rdata_o
);

  `include "sgb_assert.svh"

  // A macro output changes on writes and may go unknown while deselected, so
  // the word of the last read is kept here.
  logic             read_q;
  logic [ROW_W-1:0] read_row_q;
  logic [WIDTH-1:0] hold_q;
  logic [WIDTH-1:0] selected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q     <= 1'b0;
      read_row_q <= '0;
    end else begin
      read_q <= read_i;
      if (read_i) begin
        read_row_q <= row_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      hold_q <= selected;
    end
  end

  assign selected = WIDTH'(row_rdata_i[read_row_q]);
  assign rdata_o  = read_q ? selected : hold_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT_ALWAYS(read_row_in_range, (read_q === 1'b1) |-> (32'(read_row_q) < ROWS))

endmodule
