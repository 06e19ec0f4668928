// =============================================================================
// sgb_ram_1rw_tile.sv : one single-port ASAP7 macro of a given shape
// =============================================================================

module sgb_ram_1rw_tile
  import sgb_ram_pkg::*;
#(
  parameter  ram_shape_e  SHAPE  = SHAPE_FAKERAM7_128X64,
  localparam int unsigned TILE_W = shape_width(SHAPE),
  localparam int unsigned ADDR_W = $clog2(shape_depth(SHAPE))
) (
  input  logic              clk_i,
  input  logic              ce_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [TILE_W-1:0] wdata_i,
  output logic [TILE_W-1:0] rdata_o
);

  `include "sgb_assert.svh"

  case (SHAPE)
    SHAPE_FAKERAM7_128X64: begin : g_fakeram7_128x64
      fakeram7_128x64 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end
    SHAPE_FAKERAM7_2048X39: begin : g_fakeram7_2048x39
      fakeram7_2048x39 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end
    SHAPE_FAKERAM7_256X256: begin : g_fakeram7_256x256
      fakeram7_256x256 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end
    SHAPE_FAKERAM_256X128: begin : g_fakeram_256x128
      fakeram_256x128 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end
    SHAPE_FAKERAM_32X46: begin : g_fakeram_32x46
      fakeram_32x46 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end
    default:
    begin : g_fakeram_64x22
      fakeram_64x22 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end
  endcase

endmodule
