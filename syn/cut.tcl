# =============================================================================
# cut.tcl : cut named submodule instances out of a layout piece
# =============================================================================

yosys -import

proc selected {args} {
  return [tee -q -s result.string select -list {*}$args]
}

proc lines {text} {
  return [lsearch -all -inline -not -exact [split $text "\n"] ""]
}

set top $::env(DESIGN_NAME)
set pattern {}
foreach module $::env(SGB_CUT) {
  lappend pattern $top/t:$module
}

# Instances and their nets. The modules in SGB_CUT were read as black boxes.
# A net that fed an instance leaves the piece on an output port of its own
# name, and a net that one drove enters on an input port.
select -set cut_cells {*}$pattern
if {[llength [selected @cut_cells]] == 0} {
  error "cut: no instance of $::env(SGB_CUT) in $top"
}

# A connection by expression (a select, an inversion) has a net without a
# name, which expose skips, and its logic would be removed with the instance.
# Such a net is named after the instance pin it reaches.
foreach module $::env(SGB_CUT) {
  set ports {}
  foreach port [lines [selected =$module/x:*]] {
    lappend ports [lindex [split $port /] end]
  }
  foreach cell [lines [selected $top/t:$module]] {
    set instance [lindex [split $cell /] end]
    foreach port $ports {
      set unnamed {}
      foreach wire [lines [selected $cell %x1:+\[$port\] $cell %d]] {
        set name [string range $wire [string length $top/] end]
        if {[string index $name 0] eq "\$"} {
          lappend unnamed $name
        }
      }
      set part 0
      foreach name $unnamed {
        set new_name ${instance}_$port
        if {[llength $unnamed] > 1} {
          append new_name _$part
        }
        yosys cd $top
        yosys rename $name $new_name
        yosys cd ..
        incr part
      }
    }
  }
}
select -set cut_driven @cut_cells %co1 @cut_cells %d
select -set cut_read @cut_cells %ci1 @cut_cells %d @cut_driven %d
select -set pass_out @cut_driven $top/o:* %i
select -set new_inputs @cut_driven $top/x:* %d
select -set new_outputs @cut_read $top/x:* %d

delete @cut_cells
expose -input @new_inputs
expose @new_outputs
delete -port @pass_out

# Inputs that only passed a net on to a cut instance are dropped. Clock and
# reset stay, because the SDC names them.
opt_clean
foreach port [selected $top/i:* @new_inputs %u] {
  if {[lindex [split $port /] end] in {clk_i rst_ni}} {
    continue
  }
  if {[llength [selected $port %co1 $port %d]] == 0} {
    delete -port $port
  }
}
opt_clean

# Names from generate blocks lose their brackets and dots
yosys cd $top
foreach port [selected x:*] {
  set name [lindex [split $port /] end]
  set clean [regsub -all {[^A-Za-z0-9_]+} $name _]
  if {$clean ne $name} {
    yosys rename $name $clean
  }
}
yosys cd ..

# Ports of the piece
tee -o $::env(REPORTS_DIR)/synth_cut.txt select -list $top/x:*
