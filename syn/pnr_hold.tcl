# =============================================================================
# pnr_hold.tcl : hold buffer limit for timing repair
# =============================================================================

# The clock uncertainty applies to hold as well, and the macros carry a 50 ps hold time.
# A unit's inputs arrive 62.5 ps after the clock edge at its port, while the clock reaches
# its registers 150 to 250 ps after it. Short paths into registers and macros then need
# more hold buffers than the resizer's default limit of 20% of the instances, so the limit
# is raised. The SDC is kept as written.
if {[info procs sgb_repair_timing_helper] eq ""} {
  rename repair_timing_helper sgb_repair_timing_helper
  proc repair_timing_helper {args} {
    sgb_repair_timing_helper -max_buffer_percent $::env(SGB_HOLD_BUFFER_PERCENT) {*}$args
  }
}
