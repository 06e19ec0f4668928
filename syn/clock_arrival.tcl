# =============================================================================
# clock_arrival.tcl : register and macro clock arrival by corner
# =============================================================================

# Earliest and latest rising clock arrival at the register clock pins and at the
# macro clock pins, one line per corner
proc sgb_clock_arrival {file_name} {
  set macro_pins {}
  foreach inst [[ord::get_db_block] getInsts] {
    if {![$inst isBlock]} {
      continue
    }
    foreach iterm [$inst getITerms] {
      set net [$iterm getNet]
      if {$net ne "NULL" && [$net getSigType] eq "CLOCK" && [$iterm isInputSignal]} {
        lappend macro_pins [get_pins [$inst getName]/[[$iterm getMTerm] getName]]
      }
    }
  }
  # The RAM macros have timing checks to their clock, so all_registers lists them too
  set register_pins {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {![[sta::sta_to_db_inst [$pin instance]] isBlock]} {
      lappend register_pins $pin
    }
  }

  set report [open $file_name w]
  foreach corner $::env(CORNERS) {
    set line "corner $corner"
    foreach kind {register macro} pins [list $register_pins $macro_pins] {
      set early ""
      set late  ""
      foreach pin $pins {
        sta::redirect_string_begin
        sta::report_arrival -scene $corner $pin
        set text [sta::redirect_string_end]
        if {![regexp {\(core_clock \^\) r ([-0-9.]+):([-0-9.]+)} $text -> low high]} {
          close $report
          error "clock_arrival.tcl: no rising clock arrival at [get_full_name $pin]"
        }
        if {$early eq "" || $low < $early} {
          set early $low
        }
        if {$late eq "" || $high > $late} {
          set late $high
        }
      }
      if {$early eq ""} {
        append line [format " %s 0" $kind]
      } else {
        append line [format " %s %d early %.1f late %.1f" $kind [llength $pins] $early $late]
      }
    }
    puts $report $line
  }
  close $report
}
