# ============================================================================
# sta.tcl : slow-corner setup timing of a synthesized unit
# ============================================================================

foreach lib $::env(ZM_LIBS) {
  read_liberty $lib
}
# Each leaf block enters as the timing model of its own run
foreach model $::env(ZM_MODELS) {
  read_liberty $model
}
read_verilog $::env(ZM_NETLIST)
link_design $::env(ZM_TOP)
read_sdc $::env(ZM_SDC)

# Paths from rst_n are left out before placement. Synthesis leaves the reset
# net unbuffered across every register, and placement buffers it.
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

set report $::env(ZM_REPORT)

# Paths through a port spend the budget of section 4 of the synthesis
# document, so the worst path that starts and ends inside the unit is
# reported apart from them
group_path -name ports_in -from [all_inputs -no_clocks]
group_path -name ports_out -to [all_outputs]

# Summary
report_worst_slack -max -digits 1 > $report
report_tns -max -digits 1 >> $report
set internal [find_timing_paths -path_delay max -path_group core_clock]
if {[llength $internal] == 0} {
  puts "sta: no path inside $::env(ZM_TOP)"
  exit 1
}
set channel [open $report a]
puts $channel [format "internal worst slack max %.1f" [get_property [lindex $internal 0] slack]]
close $channel

# Worst paths
report_checks -path_delay max -group_path_count 1 -sort_by_slack -format full \
  -fields {fanout cap slew} -digits 1 >> $report
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -sort_by_slack -format end -digits 1 >> $report
report_checks -path_delay max -path_group core_clock -format full \
  -fields {fanout cap slew} -digits 1 >> $report
