source $::env(SCRIPTS_DIR)/load.tcl
source [file dirname [info script]]/crossing.tcl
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
  return [llength [clock_paths {*}$args -group_path_count 100000 -endpoint_path_count 1]]
}

proc worst_slack_of { args } {
  set slack [clock_worst {*}$args]
  return [expr { $slack eq "" ? "none" : [format %.1f $slack] }]
}

# SETUP AND HOLD AT BOTH CORNERS
close [open $paths_file w]
foreach {check delay} {setup max hold min} {
  foreach corner {WC BC} {
    report_checks -path_delay $delay -corner $corner -group_path_count 3 -endpoint_path_count 1 \
      -fields $fields -digits 1 >> $paths_file
    foreach clock [all_clocks] {
      set name [get_name $clock]
      set slack [worst_slack_of -path_delay $delay -corner $corner -to $clock]
      set failing [endpoint_count -path_delay $delay -corner $corner -to $clock -slack_max 0]
      puts $summary "$check $corner $name worst_slack $slack failing_endpoints $failing"
    }
  }
}

crossing_check $summary

# CHECKS
report_check_types -max_slew -max_capacitance -max_fanout -violators >> $paths_file
check_setup -verbose >> $paths_file
close $summary
