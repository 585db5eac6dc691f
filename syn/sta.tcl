source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# FANOUT BUFFERING
# The netlist drives wide address and control nets unbuffered. They get the gain-based buffer
# trees that the layout would build, with no wire load, before anything is timed.
set_dont_use $::env(DONT_USE_CELLS)
repair_design -pre_placement

set summary [open $::env(REPORTS_DIR)/synth_timing.txt w]
set paths_file $::env(REPORTS_DIR)/synth_paths.txt
set fields {fanout cap slew}
puts $summary "buffered [llength [get_cells *]] cells"

proc endpoint_count { args } {
  return [llength [find_timing_paths {*}$args -group_path_count 100000 -endpoint_path_count 1]]
}

# SETUP AT THE SLOW CORNER
report_checks -path_delay max -corner WC -group_path_count 3 -endpoint_path_count 1 \
  -fields $fields -digits 1 > $paths_file
foreach clock [all_clocks] {
  set name [get_name $clock]
  set worst [find_timing_paths -path_delay max -corner WC -to $clock]
  set slack [expr { [llength $worst] ? [format %.1f [get_property [lindex $worst 0] slack]] : "none" }]
  set failing [endpoint_count -path_delay max -corner WC -to $clock -slack_max 0]
  puts $summary "setup WC $name worst_slack $slack failing_endpoints $failing"
}

# HOLD AT THE FAST CORNER
report_checks -path_delay min -corner BC -group_path_count 3 -endpoint_path_count 1 \
  -fields $fields -digits 1 >> $paths_file
foreach clock [all_clocks] {
  set name [get_name $clock]
  set worst [find_timing_paths -path_delay min -corner BC -to $clock]
  set slack [expr { [llength $worst] ? [format %.1f [get_property [lindex $worst 0] slack]] : "none" }]
  set failing [endpoint_count -path_delay min -corner BC -to $clock -slack_max 0]
  puts $summary "hold BC $name worst_slack $slack failing_endpoints $failing"
}

# CHECKS
report_check_types -max_slew -max_capacitance -max_fanout -violators >> $paths_file
check_setup -verbose >> $paths_file
close $summary
