# =============================================================================
# constraints.sdc : one 320 MHz core clock, port delays
# =============================================================================

set clock_period  3125
set input_max     [expr {$clock_period * 0.30}]
set input_min     [expr {$clock_period * 0.02}]
set output_max    [expr {$clock_period * 0.30}]
set output_min    [expr {$clock_period * 0.02}]

# Clock tree insertion delay at the registers and macros, the earliest arrival at BC
# and the latest at WC after routing, rising edge, over the units laid out by make pnr
# (reports/6_clock_latency.rpt). The minimum is from sgb_model_store (66.4 ps) and the
# maximum from sgb_decision (271.0 ps), the units laid out with this SDC so far.
set tree_latency_min 66
set tree_latency_max 274

create_clock -name core_clock -period $clock_period [get_ports clk_i]

# A unit's inputs are launched, and its outputs captured, by registers of the
# neighbouring units on the same clock tree, so the port delays are referenced to a
# virtual clock that carries the tree's insertion delay. Source latency is used
# because the flow drops the network latency of a virtual clock after CTS.
create_clock -name port_clock -period $clock_period
set_clock_latency -source -min $tree_latency_min [get_clocks port_clock]
set_clock_latency -source -max $tree_latency_max [get_clocks port_clock]

set_clock_uncertainty 50 [get_clocks {core_clock port_clock}]

# Data ports
set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_ni]]
set_input_delay  -clock port_clock -max $input_max  $data_inputs
set_input_delay  -clock port_clock -min $input_min  $data_inputs
set_output_delay -clock port_clock -max $output_max [all_outputs]
set_output_delay -clock port_clock -min $output_min [all_outputs]

# The asynchronous reset is synchronized inside the block, so its assertion is not timed.
set_false_path -from [get_ports rst_ni]
