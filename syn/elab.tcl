# =============================================================================
# elab.tcl : Yosys structural checks of the whole design
# =============================================================================

proc read_list {path} {
  set files {}
  foreach line [split [read [open $path]] "\n"] {
    set line [string trim $line]
    if {$line ne "" && [string index $line 0] ne "#"} {
      lappend files $line
    }
  }
  return $files
}

# The macro models stand in for the PDK macros, which have no RTL view
proc read_design {lanes instruments} {
  set files [concat [read_list rtl/sgb.f] [read_list rtl/common/asap7/asap7_models.f]]
  yosys read_slang -D SYNTHESIS -I rtl --top sgb_top -G LANES=$lanes -G INSTRUMENTS=$instruments {*}$files
}

foreach {lanes instruments} {16 1024 4 256} {
  yosys design -reset
  read_design $lanes $instruments
  yosys hierarchy -check -top sgb_top
  yosys proc
  yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  yosys check -assert
  yosys log "elab: LANES=$lanes INSTRUMENTS=$instruments clean"
}
