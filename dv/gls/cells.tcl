# =============================================================================
# cells.tcl : netlist cells replaced by their Liberty functions
# =============================================================================

yosys -import

# Each standard cell is replaced by its Liberty function in place, and the
# netlist keeps its modules. The macros stay black boxes, which the macro
# simulation models fill in.
foreach lib $::env(SGB_LIBS) {
  if {[string match "fake*" [file tail $lib]]} {
    read_liberty -lib $lib
  } else {
    read_liberty -ignore_miss_func $lib
  }
}

# One part of the netlist, whose modules carry keep_hierarchy and so are not
# flattened into one another. Without a top, flatten keeps the modules that
# only other parts instantiate.
read_verilog $::env(SGB_PART)
setattr -mod -unset top
flatten -noscopeinfo
yosys rename -hide w:*
opt_clean -purge
setattr -mod -set blackbox 1 *_ASAP7_75t_R
write_verilog -noattr $::env(SGB_OUT)
