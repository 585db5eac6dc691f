source $::env(SCRIPTS_DIR)/load.tcl
source [file dirname [info script]]/crossing.tcl

# LINK
# GFH_NETLISTS holds the top-level glue and one netlist per unit parameterization.
source_env_var_if_exists PLATFORM_TCL
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
foreach netlist $::env(GFH_NETLISTS) {
  read_verilog $netlist
}
link_design gfh_top
read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl

# UNIT BOUNDARIES
# Every top-level net is traced from its receiving unit pins back through the glue cells to the
# unit pins or input ports that drive it. Pin objects survive the buffering below.
proc unit_of { pin } {
  if { [regexp {^(u_[^/]+)/} [get_full_name $pin] -> unit] } {
    return $unit
  }
  return ""
}

proc source_pins { net } {
  global sources
  set key [get_full_name $net]
  if { [info exists sources($key)] } {
    return $sources($key)
  }
  set sources($key) {}
  set result {}
  foreach port [get_ports -quiet -of_objects $net] {
    if { [get_property $port direction] == "input" } {
      lappend result [list inputs $port]
    }
  }
  foreach pin [get_pins -quiet -of_objects $net -filter "direction == output"] {
    set unit [unit_of $pin]
    if { $unit != "" } {
      lappend result [list $unit $pin]
      continue
    }
    foreach input [get_pins -of_objects [get_cells -of_objects $pin] -filter "direction == input"] {
      set input_net [get_nets -quiet -of_objects $input]
      if { $input_net != "" } {
        lappend result {*}[source_pins $input_net]
      }
    }
  }
  set sources($key) $result
  return $result
}

set clock_nets [list [get_full_name [get_nets i_clk]] [get_full_name [get_nets i_mac_clk]]]
foreach net [get_nets *] {
  set name [get_full_name $net]
  if { [string first / $name] >= 0 || [lsearch -exact $clock_nets $name] >= 0 } {
    continue
  }
  set loads {}
  foreach pin [get_pins -quiet -of_objects $net -filter "direction == input"] {
    set unit [unit_of $pin]
    if { $unit != "" } {
      lappend loads [list $unit $pin]
    }
  }
  foreach port [get_ports -quiet -of_objects $net] {
    if { [get_property $port direction] == "output" } {
      lappend loads [list outputs $port]
    }
  }
  if { ![llength $loads] } {
    continue
  }
  foreach source [source_pins $net] {
    lassign $source driver driver_pin
    foreach load $loads {
      lassign $load receiver receiver_pin
      if { $driver != $receiver } {
        lappend from_pins($driver,$receiver) $driver_pin
        lappend to_pins($driver,$receiver) $receiver_pin
      }
    }
  }
}

# FANOUT BUFFERING
# As in the unit runs, with the unit nets now driven by real cells.
set_dont_use $::env(DONT_USE_CELLS)
repair_design -pre_placement

# CROSSINGS
proc pair_args { pair } {
  global from_pins to_pins
  lassign [split $pair ,] driver receiver
  set from [lsort -unique $from_pins($pair)]
  set to [lsort -unique $to_pins($pair)]
  set args [list [expr { $driver == "inputs" ? "-from" : "-through" }] $from]
  lappend args [expr { $receiver == "outputs" ? "-to" : "-through" }] $to
  return $args
}

proc worst { paths } {
  set slack ""
  set text "none"
  foreach path $paths {
    set value [get_property $path slack]
    if { $slack == "" || $value < $slack } {
      set slack $value
      set text "[format %.1f $value] [get_full_name [get_property $path startpoint]]\
        [get_full_name [get_property $path endpoint]]"
    }
  }
  return $text
}

set summary [open $::env(REPORTS_DIR)/top_timing.txt w]
set paths_file $::env(REPORTS_DIR)/top_paths.txt
set fields {fanout cap slew}
close [open $paths_file w]
puts $summary "linked [llength [get_cells *]] cells"
foreach pair [lsort [array names from_pins]] {
  set args [pair_args $pair]
  foreach check {{max WC setup} {max BC setup} {min WC hold} {min BC hold}} {
    lassign $check delay corner name
    set search [list -path_delay $delay -corner $corner {*}$args]
    set failing [llength [find_timing_paths {*}$search -slack_max 0 -group_path_count 100000 \
      -endpoint_path_count 1]]
    set worst_path [worst [find_timing_paths {*}$search -group_path_count 1]]
    puts $summary "[string map {, " "} $pair] $name $corner failing $failing worst $worst_path"
    report_checks {*}$search -group_path_count 1 -fields $fields -digits 1 >> $paths_file
  }
  flush $summary
}

# CLOCK CROSSINGS
crossing_check $summary

# WHOLE DESIGN
foreach {check delay} {setup -max hold -min} {
  foreach corner {WC BC} {
    puts $summary "design $check $corner [format %.1f [worst_slack $delay -corner $corner]]"
  }
}
close $summary
