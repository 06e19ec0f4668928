// =============================================================================
// tb_unit_pkg.sv : helper functions of the unit testbenches
// =============================================================================

package tb_unit_pkg;

  // Byte enables of a 64-bit beat widened to a bit mask
  function automatic logic [63:0] keep_mask(logic [7:0] keep);
    logic [63:0] mask;
    for (int i = 0; i < 8; i++) begin
      mask[8*i+:8] = {8{keep[i]}};
    end
    return mask;
  endfunction

endpackage
