# =============================================================================
# constraints.sdc : one 320 MHz core clock, port delays
# =============================================================================

set clock_period  3125
set uncertainty   50
set input_max     [expr {$clock_period * 0.30}]
set input_min     [expr {$clock_period * 0.02}]
set output_max    [expr {$clock_period * 0.30}]
set output_min    [expr {$clock_period * 0.02}]

create_clock -name core_clock -period $clock_period [get_ports clk_i]
set_clock_uncertainty $uncertainty [get_clocks core_clock]

# =============================================================================
# Reference register
# =============================================================================

# A unit's inputs are launched, and its outputs captured, by registers of the
# neighbouring units, which sit on the same balanced clock tree. Every port delay
# is therefore taken from the clock arrival at one register of the unit itself,
# so that each corner sees that corner's insertion delay once the clock is
# propagated. The register is the first clock pin in name order, because any
# balanced sink stands for the tree and a fixed order keeps the same pin through
# the flow's SDC rewrites.
set reference_pin  ""
set reference_name ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  set name [get_full_name $pin]
  if {$reference_pin eq "" || [string compare $name $reference_name] < 0} {
    set reference_pin  $pin
    set reference_name $name
  }
}
if {$reference_pin eq ""} {
  error "constraints.sdc: no register clock pin to reference the port delays to"
}

# =============================================================================
# Split path budgets
# =============================================================================

# A layout piece has ports where its unit has none, and a register-to-register
# path of the unit that crosses such a port is split in two. Each side gets the
# external delay that leaves it its own part of the period, so that the two
# parts of the path add up to the period less the uncertainty. The key is the
# piece, UNIT.rest for a unit with submodules cut out, and each row gives a port
# pattern, input or output, and the maximum external delay in ps.
set budgets [dict create]

# Tree level: the compare result leaves on next_position_o and, two levels down,
# becomes read_addr_i at the node bank address, and position_i at a register one
# level down. The output delay is the bank address path of the placed level, 252 ps
# from read_addr_i to the macro address pin at WC (make pnr-unit
# UNIT=sgb_tree_level PNR_STAGE=place), plus the macro's 50 ps setup, rounded up to
# 350 ps. The two inputs take the rest of the period. feature_i and missing_i come
# from the tree array's feature registers and keep the delay of a unit port.
set level_address 350
dict set budgets sgb_tree_level [list \
  next_position_o output $level_address \
  read_addr_i     input  [expr {$clock_period - $uncertainty - $level_address}] \
  position_i      input  [expr {$clock_period - $uncertainty - $level_address}]]

# =============================================================================
# Port delays
# =============================================================================

set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_ni]]
set_input_delay  -clock core_clock -reference_pin $reference_pin -max $input_max  $data_inputs
set_input_delay  -clock core_clock -reference_pin $reference_pin -min $input_min  $data_inputs
set_output_delay -clock core_clock -reference_pin $reference_pin -max $output_max [all_outputs]
set_output_delay -clock core_clock -reference_pin $reference_pin -min $output_min [all_outputs]

set piece [current_design]
if {[info exists ::env(SGB_CUT)] && [string trim $::env(SGB_CUT)] ne ""} {
  append piece .rest
}
if {[dict exists $budgets $piece]} {
  foreach {pattern direction delay} [dict get $budgets $piece] {
    set ports [get_ports $pattern]
    if {[llength $ports] == 0} {
      error "constraints.sdc: no port $pattern in $piece"
    }
    if {$direction eq "input"} {
      set_input_delay -clock core_clock -reference_pin $reference_pin -max $delay $ports
    } else {
      set_output_delay -clock core_clock -reference_pin $reference_pin -max $delay $ports
    }
  }
}

# The asynchronous reset is synchronized inside the block, so its assertion is not timed.
set_false_path -from [get_ports rst_ni]
