# =============================================================================
# pnr_final.tcl : slack by corner and unrouted nets after routing
# =============================================================================

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# Slack by corner
foreach corner $::env(CORNERS) {
  puts $report [format "corner %-3s setup_ws %10.1f setup_tns %10.1f hold_ws %10.1f hold_tns %10.1f" \
    $corner \
    [worst_slack -corner $corner -max] \
    [total_negative_slack -corner $corner -max] \
    [worst_slack -corner $corner -min] \
    [total_negative_slack -corner $corner -min]]
}

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"
close $report
