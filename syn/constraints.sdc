# ============================================================================
# constraints.sdc : clock and port timing for every synthesized unit
# ============================================================================

# ----------------------------------------------------------------------------
# Clock, 491.52 MHz
# ----------------------------------------------------------------------------
set clock_period 2034

create_clock -name core_clock -period $clock_period [get_ports clk]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# Every unit leaves half the cycle to the logic on the far side of a port,
# so a path from a register of one unit to a register of its neighbour fits
# in the cycle when both units meet these delays. A neighbour holds its data
# for at least 50 ps after the edge. The minimum output delay is negative so
# that every output is held to that contract as a 50 ps hold requirement.
set input_delay_max  [expr {$clock_period * 0.5}]
set input_delay_min  50
set output_delay_max [expr {$clock_period * 0.5}]
set output_delay_min -50

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock core_clock $data_inputs
set_input_delay  -min $input_delay_min  -clock core_clock $data_inputs
set_output_delay -max $output_delay_max -clock core_clock [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock [all_outputs]
