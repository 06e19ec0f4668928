# =============================================================================
# constraints.sdc : one 320 MHz core clock, port delays
# =============================================================================

set clock_period  3125
set input_max     [expr {$clock_period * 0.30}]
set input_min     [expr {$clock_period * 0.02}]
set output_max    [expr {$clock_period * 0.30}]
set output_min    [expr {$clock_period * 0.02}]

create_clock -name core_clock -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clock]

# Data ports
set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_ni]]
set_input_delay  -clock core_clock -max $input_max  $data_inputs
set_input_delay  -clock core_clock -min $input_min  $data_inputs
set_output_delay -clock core_clock -max $output_max [all_outputs]
set_output_delay -clock core_clock -min $output_min [all_outputs]

# The asynchronous reset is synchronized inside the block, so its assertion is not timed.
set_false_path -from [get_ports rst_ni]
