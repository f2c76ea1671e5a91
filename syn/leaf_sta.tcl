# ============================================================================
# leaf_sta.tcl : timing model and internal paths of one leaf
# ============================================================================

foreach lib $::env(ZM_LIBS) {
  read_liberty $lib
}
read_verilog $::env(ZM_NETLIST)
link_design $::env(ZM_TOP)
read_sdc $::env(ZM_SDC)

# Paths through the ports are timed in the unit, through the model below
set registers_from [all_registers -clock_pins]
set registers_to [all_registers -data_pins]
set report $::env(ZM_REPORT)

# Summary of the register-to-register paths
set worst [find_timing_paths -path_delay max -from $registers_from -to $registers_to]
if {[llength $worst] == 0} {
  set worst_slack 0.0
  puts "leaf_sta: no register-to-register path in $::env(ZM_TOP)"
} else {
  set worst_slack [get_property [lindex $worst 0] slack]
}
set failing [find_timing_paths -path_delay max -from $registers_from -to $registers_to \
  -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
set total 0.0
foreach path $failing {
  set total [expr {$total + [get_property $path slack]}]
}
set channel [open $report w]
puts $channel [format "worst slack max %.1f" $worst_slack]
puts $channel [format "tns max %.1f" $total]
close $channel

# Worst path
report_checks -path_delay max -from $registers_from -to $registers_to -format full \
  -fields {fanout cap slew} -digits 1 >> $report

# Ports as setup, hold and clock-to-output arcs
write_timing_model -library_name $::env(ZM_CELL) -cell_name $::env(ZM_CELL) $::env(ZM_MODEL)
