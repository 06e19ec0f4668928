# =============================================================================
# pnr_final.tcl : slack, unrouted nets and clock arrival after routing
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

# Register clock arrival by corner
set latency_file $::env(REPORTS_DIR)/6_clock_latency.rpt
file delete $latency_file
foreach corner $::env(CORNERS) {
  set latency [open $latency_file a]
  puts $latency "corner $corner"
  close $latency
  if {[catch {report_clock_latency -clocks core_clock -scenes $corner >> $latency_file} message]} {
    set latency [open $latency_file a]
    puts $latency "error: $message"
    close $latency
  }
}

# Register and macro clock arrival by corner
source $::env(SGB_ROOT)/syn/clock_arrival.tcl
sgb_clock_arrival $::env(REPORTS_DIR)/6_clock_arrival.rpt
