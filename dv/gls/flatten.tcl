# =============================================================================
# flatten.tcl : netlist flattened to gate primitives
# =============================================================================

yosys -import

# Standard cells are read with their Liberty functions and the macros as black
# boxes, which the macro simulation models fill in
foreach lib $::env(SGB_LIBS) {
  if {[string match "fake*" [file tail $lib]]} {
    read_liberty -lib $lib
  } else {
    read_liberty -ignore_miss_func $lib
  }
}

# One module of gate primitives. A cell instance costs a simulator far more
# than the few gates of its function, so no cell module is kept.
read_verilog $::env(SGB_NETLIST)
hierarchy -top sgb_top
setattr -mod -unset keep_hierarchy
flatten -noscopeinfo
yosys rename -hide w:*

# Constants, duplicate gates and the unused set and reset of the flops are
# folded. The -keepdc options keep every unknown value that the cells would
# propagate.
opt_expr -keepdc
opt_merge
opt_dff -nodffe -nosdff -keepdc
opt_expr -keepdc
opt_merge
opt_clean -purge
stat
write_verilog -noattr $::env(SGB_OUT)
