# =============================================================================
# sta.tcl : slow-corner timing and cell census of a synthesized netlist
# =============================================================================

set out_dir $::env(SGB_TIMING_DIR)
file mkdir $out_dir

foreach lib $::env(SGB_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SGB_NETLIST)
link_design $::env(SGB_TOP)
read_sdc $::env(SGB_SDC)

# Before placement the reset tree is unbuffered, so only data pins are timed
set sta_recovery_removal_checks_enabled 0

# Summary
set summary [open $out_dir/summary.txt w]
puts $summary "worst_slack [expr {[sta::worst_slack_cmd max] * 1e12}]"
puts $summary "tns [expr {[sta::total_negative_slack_cmd max] * 1e12}]"
close $summary

# Worst endpoints: endpoint, slack in ps, cells on the path, startpoint
set paths [open $out_dir/paths.txt w]
foreach path_end [find_timing_paths -path_delay max -group_path_count [expr {[info exists ::env(SGB_PATHS)] ? $::env(SGB_PATHS) : 20}] -endpoint_path_count 1 \
                    -sort_by_slack] {
  set depth 0
  set start ""
  # The pins run from the endpoint back to the startpoint, and past a register's
  # clock pin on to the clock port
  foreach pin [[$path_end path] pins] {
    set start [get_full_name $pin]
    if {[get_property $pin is_register_clock]} {
      break
    }
    if {[get_property $pin direction] eq "output"} {
      incr depth
    }
  }
  set slack [expr {[$path_end slack] * 1e12}]
  puts $paths "path [get_full_name [$path_end pin]] $slack $depth $start"
}
close $paths

# Cell census: instance, library cell, area, register
set cells [open $out_dir/cells.txt w]
set registers [dict create]
foreach cell [all_registers -cells] {
  dict set registers [get_full_name $cell] 1
}
foreach cell [get_cells -hierarchical *] {
  set lib_cell [get_property $cell liberty_cell]
  if {$lib_cell eq "NULL" || $lib_cell eq ""} {
    continue
  }
  set name [get_full_name $cell]
  puts $cells "cell $name [get_name $lib_cell] [get_property $lib_cell area] [dict exists $registers $name]"
}
close $cells
