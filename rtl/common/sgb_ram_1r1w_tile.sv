// =============================================================================
// sgb_ram_1r1w_tile.sv : one ASAP7 register file of a given shape
// =============================================================================

module sgb_ram_1r1w_tile
  import sgb_ram_pkg::*;
#(
  parameter  ram_shape_e  SHAPE  = SHAPE_FAKEREGFILE_128X64,
  localparam int unsigned TILE_W = shape_width(SHAPE),
  localparam int unsigned ADDR_W = $clog2(shape_depth(SHAPE))
) (
  input  logic              clk_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] waddr_i,
  input  logic [TILE_W-1:0] wdata_i,
  input  logic              re_i,
  input  logic [ADDR_W-1:0] raddr_i,
  output logic [TILE_W-1:0] rdata_o
);

  `include "sgb_assert.svh"

  case (SHAPE)
    SHAPE_FAKEREGFILE_128X64: begin : g_fakeregfile_128x64
      fakeregfile_128x64 u_macro (
        .wclk     (clk_i),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i),
        .wmask_in ('1),
        .rclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o)
      );
    end
    default:
    begin : g_fakeregfile_32x46
      fakeregfile_32x46 u_macro (
        .wclk     (clk_i),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i),
        .wmask_in ('1),
        .rclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o)
      );
    end
  endcase

endmodule
