source $::env(SCRIPTS_DIR)/load.tcl
source [file dirname [info script]]/crossing.tcl

set unit $::env(DESIGN_NICKNAME)
set log_dir $::env(LOG_DIR)
set results_dir $::env(RESULTS_DIR)
set reports_dir $::env(REPORTS_DIR)

proc fail { message } {
  puts "pnr_check: $message"
  exit 1
}

proc read_text { path } {
  if { ![file exists $path] } {
    fail "missing $path"
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# The final metrics repeat some keys, first with the filler cells and then without, so the last one
# is taken.
proc metric { path key } {
  set matches [regexp -all -inline "\"$key\": (\[-0-9.eE+\]+)" [read_text $path]]
  if { [llength $matches] == 0 } {
    fail "no $key in $path"
  }
  return [lindex $matches end]
}

# RUN TIME AND MEMORY
set seconds 0.0
set peak_kb 0
foreach stage {1_2_yosys 2_1_floorplan 2_4_floorplan_pdn 3_3_place_gp 3_5_place_dp 4_1_cts \
  5_1_grt 5_2_route 5_3_fillcell 6_report} {
  if { [llength [glob -nocomplain $log_dir/$stage.log]] == 0 } {
    fail "missing log $stage.log"
  }
}
foreach path [lsort [glob $log_dir/\[1-6\]_*.log]] {
  set text [read_text $path]
  set found 0
  foreach {line hours minutes secs kb} [regexp -all -inline \
    {Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\.[^\n]*Peak memory: (\d+)KB} $text] {
    if { $hours eq "" } {
      set hours 0
    }
    set seconds [expr { $seconds + 3600 * $hours + 60 * [scan $minutes %d] + $secs }]
    set peak_kb [expr { max($peak_kb, $kb) }]
    set found 1
  }
  if { !$found && ![string match *canonicalize* $path] } {
    fail "no elapsed time in $path"
  }
}

# ROUTER VIOLATIONS
set drc [metric $log_dir/5_2_route.json detailedroute__route__drc_errors]
set route_log [read_text $log_dir/5_2_route.log]
set counts [regexp -all -inline {Number of violations = (\d+)} $route_log]
if { [llength $counts] == 0 } {
  fail "no violation count in 5_2_route.log"
}
if { [lindex $counts end] != $drc } {
  fail "router log and metrics disagree on violations"
}

# SIZE
set final_json $log_dir/6_report.json
set cells [metric $final_json finish__design__instance__count__stdcell]
set macros [metric $final_json finish__design__instance__count__macros]
set area [metric $final_json finish__design__instance__area]
set utilization [metric $final_json finish__design__instance__utilization]

# PORT DELAYS
# Every port but a clock must keep a minimum and a maximum delay in the constraints of each stage.
load_design 6_final.odb 6_final.sdc
set block [ord::get_db_block]
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
set ports {}
foreach bterm [$block getBTerms] {
  if { [[$bterm getNet] getSigType] in {POWER GROUND} } {
    continue
  }
  if { [$bterm getName] ni $clock_ports } {
    lappend ports [$bterm getName]
  }
}
if { [llength $ports] == 0 } {
  fail "no ports found"
}
set stage_sdcs [lsort [glob -nocomplain $results_dir/\[1-6\]_*.sdc]]
set stage_sdcs [lsearch -all -inline -not $stage_sdcs *1_2_yosys.sdc]
if { [llength $stage_sdcs] < 6 } {
  fail "fewer than six stage constraint files in $results_dir"
}
set undelayed 0
foreach path $stage_sdcs {
  array unset bound
  foreach {line kind limit port} [regexp -all -line -inline \
    {^set_(input|output)_delay \S+ -clock \[get_clocks \{[^\}]+\}\]( -min| -max)? -add_delay\
      (?:-reference_pin \[get_pins \{[^\}]+\}\] )?\[get_ports \{([^\}]+)\}\]$} [read_text $path]] {
    set limit [string trim $limit]
    if { $limit eq "" } {
      set bound($port,-min) 1
      set bound($port,-max) 1
    } else {
      set bound($port,$limit) 1
    }
  }
  foreach port $ports {
    if { ![info exists bound($port,-min)] || ![info exists bound($port,-max)] } {
      puts "pnr_check: [file tail $path] lacks a minimum or maximum delay on $port"
      incr undelayed
    }
  }
}

# UNROUTED NETS
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}

# SUPPLY
# Every supply pin of a cell, RAM macro or part must sit on a supply net, and the grid of each net
# must reach all of them from the supply pins of the run. The grid check raises PSM-0069 on an open
# and writes each open pin or floating shape to its error file.
set supply_open 0
foreach inst [$block getInsts] {
  foreach iterm [$inst getITerms] {
    if { [[$iterm getMTerm] getSigType] in {POWER GROUND} && [$iterm getNet] eq "NULL" } {
      if { $supply_open < 10 } {
        puts "pnr_check: [$inst getName]/[[$iterm getMTerm] getName] is on no supply net"
      }
      incr supply_open
    }
  }
}
foreach name {VDD VSS} {
  set net [$block findNet $name]
  if { $net eq "NULL" || [$net getSigType] ni {POWER GROUND} } {
    fail "no supply net $name"
  }
  set error_file $reports_dir/pnr_supply_$name.rpt
  file delete $error_file
  if { [catch { check_power_grid -net $name -error_file $error_file } message] } {
    if { $message ne "PSM-0069" } {
      fail "power grid check of $name stopped: $message"
    }
    set opens [regexp -all -line {^violation type: Unconnected} [read_text $error_file]]
    incr supply_open [expr { max($opens, 1) }]
  }
}

# TIMING
read_spef $results_dir/6_final.spef
set_propagated_clock [all_clocks]

proc failing { args } {
  set total 0.0
  set count 0
  foreach path [clock_paths {*}$args -slack_max 0 -group_path_count 1000000 \
    -endpoint_path_count 1] {
    set total [expr { $total + [get_property $path slack] }]
    incr count
  }
  return [list $count $total]
}

# Setup and hold are checked at both corners.
set details [open $reports_dir/pnr_timing.txt w]
array set wns {setup,WC "" setup,BC "" hold,WC "" hold,BC ""}
set tns_wc 0.0
foreach clock [all_clocks] {
  set name [get_name $clock]
  set line $name
  foreach {check delay} {setup max hold min} {
    foreach corner {WC BC} {
      set slack [clock_worst -path_delay $delay -corner $corner -to $clock]
      if { $slack eq "" } {
        fail "no timed $check path to $name at $corner"
      }
      lassign [failing -path_delay $delay -corner $corner -to $clock] count total
      append line [format " %s %s worst %.1f tns %.1f failing %d" $check $corner $slack $total \
        $count]
      if { $check eq "setup" && $corner eq "WC" } {
        set tns_wc [expr { $tns_wc + $total }]
      }
      if { $wns($check,$corner) eq "" || $slack < $wns($check,$corner) } {
        set wns($check,$corner) $slack
      }
    }
  }
  puts $details $line
}
lassign [crossing_check $details] cross_max cross_min cross_open

# Resets were timed with an ideal driver before placement, so their buffer trees are shown apart.
foreach port [get_ports -quiet *rst_n] {
  set line [get_full_name $port]
  foreach {check delay} {setup max hold min} {
    foreach corner {WC BC} {
      set slack [clock_worst -path_delay $delay -corner $corner -from $port]
      append line " $check $corner worst [expr { $slack eq "" ? "none" : [format %.1f $slack] }]"
    }
  }
  puts $details $line
}
set slew_cap [expr { [sta::max_slew_violation_count] + [sta::max_capacitance_violation_count] }]
puts $details "max slew violations [sta::max_slew_violation_count]"
puts $details "max capacitance violations [sta::max_capacitance_violation_count]"
close $details

# SUMMARY LINE
# A unit without a second clock has no crossing, and its crossing slacks read "none".
set cross_pass [expr { $cross_open == 0 }]
foreach slack [list $cross_max $cross_min] {
  if { $slack ne "none" && $slack < 0 } {
    set cross_pass 0
  }
}
set pass [expr { $drc == 0 && $unrouted == 0 && $supply_open == 0 && $undelayed == 0 \
  && $wns(setup,WC) >= 0 && $wns(setup,BC) >= 0 && $wns(hold,WC) >= 0 && $wns(hold,BC) >= 0 \
  && $cross_pass && $slew_cap == 0 }]
set line [format "%-20s %s cells %d macros %d area_um2 %.0f util_pct %.1f wns_wc_ps %.1f\
  wns_bc_ps %.1f tns_wc_ps %.1f hold_wc_ps %.1f hold_bc_ps %.1f cross_max_ps %s cross_min_ps %s\
  cross_open %d drc %d unrouted %d supply_open %d undelayed_ports %d slew_cap %d run_min %.0f\
  peak_gb %.1f" \
  $unit [expr { $pass ? "PASS" : "FAIL" }] $cells $macros $area [expr { 100 * $utilization }] \
  $wns(setup,WC) $wns(setup,BC) $tns_wc $wns(hold,WC) $wns(hold,BC) $cross_max $cross_min \
  $cross_open $drc $unrouted $supply_open $undelayed $slew_cap [expr { $seconds / 60 }] \
  [expr { $peak_kb / 1048576.0 }]]
set summary [open $reports_dir/pnr_check.txt w]
puts $summary $line
close $summary
puts $line
exit
