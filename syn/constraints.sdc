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
# A neighbouring unit spends a quarter of the cycle on its side of a port
# and holds its data for at least 50 ps after the edge.
set input_delay_max  [expr {$clock_period * 0.25}]
set input_delay_min  50
set output_delay_max [expr {$clock_period * 0.25}]
set output_delay_min 50

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock core_clock $data_inputs
set_input_delay  -min $input_delay_min  -clock core_clock $data_inputs
set_output_delay -max $output_delay_max -clock core_clock [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock [all_outputs]
