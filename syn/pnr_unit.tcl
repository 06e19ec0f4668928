# =============================================================================
# pnr_unit.tcl : per-unit repair and routing settings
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

# The platform derates every routing layer by 25% for global routing. A unit
# whose pins crowd its edges can take a smaller derate (routing_adjustment_UNIT),
# because the detailed router still checks every track. The routing layers are
# known to the flow from global routing on, so CTS skips this.
if {[info exists ::env(SGB_ROUTING_ADJUSTMENT)] && $::env(SGB_ROUTING_ADJUSTMENT) ne ""
    && [info exists ::env(MIN_ROUTING_LAYER)]} {
  set_global_routing_layer_adjustment \
    $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) $::env(SGB_ROUTING_ADJUSTMENT)
}
