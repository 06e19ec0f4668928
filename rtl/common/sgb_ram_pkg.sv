// =============================================================================
// sgb_ram_pkg.sv : RAM views and ASAP7 macro shapes
// =============================================================================

package sgb_ram_pkg;

  // ===========================================================================
  // Flop or macro view
  // ===========================================================================

  // Arrays above this size map to macros in the synthesis view
  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  // Arrays shallower than the smallest macro stay as flops too, because most of
  // every macro would go unused.
  localparam int unsigned MACRO_MIN_DEPTH = 32;

`ifdef SYNTHESIS
  localparam bit MACRO_VIEW = 1'b1;
`elsif SGB_MACRO_VIEW
  localparam bit MACRO_VIEW = 1'b1;
`else
  localparam bit MACRO_VIEW = 1'b0;
`endif

  function automatic bit use_macro(int unsigned width, int unsigned depth);
    return MACRO_VIEW && (width * depth > FLOP_LIMIT_BITS) && (depth >= MACRO_MIN_DEPTH);
  endfunction

  // ===========================================================================
  // Macro shapes
  // ===========================================================================

  // Listed in the order of the flow's macro list, single-port RAMs first
  typedef enum int unsigned {
    SHAPE_FAKERAM7_128X64,
    SHAPE_FAKERAM7_2048X39,
    SHAPE_FAKERAM7_256X256,
    SHAPE_FAKERAM_256X128,
    SHAPE_FAKERAM_32X46,
    SHAPE_FAKERAM_64X22,
    SHAPE_FAKEREGFILE_128X64,
    SHAPE_FAKEREGFILE_32X46
  } ram_shape_e;

  function automatic int unsigned shape_depth(ram_shape_e shape);
    case (shape)
      SHAPE_FAKERAM7_128X64:    return 128;
      SHAPE_FAKERAM7_2048X39:   return 2048;
      SHAPE_FAKERAM7_256X256:   return 256;
      SHAPE_FAKERAM_256X128:    return 256;
      SHAPE_FAKERAM_32X46:      return 32;
      SHAPE_FAKERAM_64X22:      return 64;
      SHAPE_FAKEREGFILE_128X64: return 128;
      default:                  return 32;
    endcase
  endfunction

  function automatic int unsigned shape_width(ram_shape_e shape);
    case (shape)
      SHAPE_FAKERAM7_128X64:    return 64;
      SHAPE_FAKERAM7_2048X39:   return 39;
      SHAPE_FAKERAM7_256X256:   return 256;
      SHAPE_FAKERAM_256X128:    return 128;
      SHAPE_FAKERAM_32X46:      return 46;
      SHAPE_FAKERAM_64X22:      return 22;
      SHAPE_FAKEREGFILE_128X64: return 64;
      default:                  return 46;
    endcase
  endfunction

  // Liberty area in hundredths of a square micron
  function automatic int unsigned shape_area(ram_shape_e shape);
    case (shape)
      SHAPE_FAKERAM7_128X64:    return 34398;
      SHAPE_FAKERAM7_2048X39:   return 335386;
      SHAPE_FAKERAM7_256X256:   return 275188;
      SHAPE_FAKERAM_256X128:    return 137594;
      SHAPE_FAKERAM_32X46:      return 6181;
      SHAPE_FAKERAM_64X22:      return 5912;
      SHAPE_FAKEREGFILE_128X64: return 27519;
      default:                  return 8241;
    endcase
  endfunction

  // ===========================================================================
  // Tiling
  // ===========================================================================

  function automatic int unsigned tile_rows(ram_shape_e shape, int unsigned depth);
    return (depth + shape_depth(shape) - 1) / shape_depth(shape);
  endfunction

  function automatic int unsigned tile_cols(ram_shape_e shape, int unsigned width);
    return (width + shape_width(shape) - 1) / shape_width(shape);
  endfunction

  // Each macro also costs halo and pin routing, so a few large tiles win over
  // many small ones of the same area.
  localparam int unsigned TILE_OVERHEAD = 20000;

  // Cheapest shape from first to last, the earlier one on a tie
  function automatic ram_shape_e best_shape(ram_shape_e first, ram_shape_e last, int unsigned width,
                                            int unsigned depth);
    int unsigned best_cost;
    int unsigned cost;
    ram_shape_e  shape;
    ram_shape_e  best;
    best      = first;
    best_cost = '1;
    for (int unsigned s = first; s <= last; s++) begin
      shape = ram_shape_e'(s);
      cost = tile_rows(shape, depth) * tile_cols(shape, width) *
        (shape_area(shape) + TILE_OVERHEAD);
      if (cost < best_cost) begin
        best_cost = cost;
        best      = shape;
      end
    end
    return best;
  endfunction

endpackage
