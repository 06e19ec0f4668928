# =============================================================================
# pnr_hold.tcl : hold buffer limit of one unit for timing repair
# =============================================================================

# The resizer stops adding hold buffers at 20% of the instances. A unit that
# needs more is named with its own limit in the Makefile (hold_percent_UNIT),
# and every other unit keeps the default.
if {[info exists ::env(SGB_HOLD_BUFFER_PERCENT)]
    && $::env(SGB_HOLD_BUFFER_PERCENT) ne ""
    && [info procs sgb_repair_timing_helper] eq ""} {
  rename repair_timing_helper sgb_repair_timing_helper
  proc repair_timing_helper {args} {
    sgb_repair_timing_helper -max_buffer_percent $::env(SGB_HOLD_BUFFER_PERCENT) {*}$args
  }
}
