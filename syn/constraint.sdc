# CLOCKS
# Times are in picoseconds, loads in femtofarads (ASAP7 Liberty units).
set clk_period 1627.604
set mac_period 2560

create_clock -name core_clk -period $clk_period [get_ports i_clk]
set mac_clock_port [get_ports -quiet i_mac_clk]
if { [llength $mac_clock_port] } {
  create_clock -name mac_clk -period $mac_period $mac_clock_port

  # The two domains meet only in the gray-coded crossing FIFOs and the synchronizer wrappers.
  set_clock_groups -asynchronous -group core_clk -group mac_clk
}

# PORT GROUPS
set core_inputs {}
set mac_inputs {}
set reset_inputs {}
foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if { [string match i_mac_* $name] } {
    lappend mac_inputs $port
  } else {
    lappend core_inputs $port
  }
  if { [string match *rst_n $name] } {
    lappend reset_inputs $port
  }
}
set core_outputs {}
set mac_outputs {}
foreach port [all_outputs] {
  if { [string match o_mac_* [get_full_name $port]] } {
    lappend mac_outputs $port
  } else {
    lappend core_outputs $port
  }
}

# PORT DELAYS
# The far end takes a fifth of the period at most. Inputs change no earlier than 30 ps after the
# edge, less than the fast-corner clock-to-output delay of the ASAP7 flops.
set io_fraction 0.2
set input_min 30
set output_min 0

# A unit sits on the balanced clock tree of the top level, so the flops beyond its ports take the
# clock as late as its own. Port delays are therefore counted from the clock pin of one flop of
# the unit. That adds the insertion delay of the tree once it is built, and nothing while the clock
# is ideal. A run without a flop in the domain keeps the clock edge.
proc port_reference { clock } {
  foreach pin [all_registers -edge_triggered -clock_pins -clock $clock] {
    if { [string match DFF* [get_property [get_cells -of_objects $pin] ref_name]] } {
      return [list -reference_pin $pin]
    }
  }
  return {}
}

proc port_delays { clock period inputs outputs } {
  global io_fraction input_min output_min
  set reference [port_reference $clock]
  if { [llength $inputs] } {
    set_input_delay -clock $clock {*}$reference -max [expr { $io_fraction * $period }] $inputs
    set_input_delay -clock $clock {*}$reference -min $input_min $inputs
  }
  if { [llength $outputs] } {
    set_output_delay -clock $clock {*}$reference -max [expr { $io_fraction * $period }] $outputs
    set_output_delay -clock $clock {*}$reference -min $output_min $outputs
  }
}

port_delays core_clk $clk_period $core_inputs $core_outputs
if { [llength $mac_clock_port] } {
  port_delays mac_clk $mac_period $mac_inputs $mac_outputs
}

# PORT DRIVE AND LOAD
# Resets keep an ideal driver until the layout builds their buffer trees.
set data_inputs {}
foreach port [concat $core_inputs $mac_inputs] {
  if { [lsearch -exact $reset_inputs $port] < 0 } {
    lappend data_inputs $port
  }
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# EXCEPTIONS
# i_tod is captured only while it is stable, from 100 ns before the PPS edge to 2 us after it.
set tod_inputs [get_ports -quiet i_tod*]
if { [llength $tod_inputs] } {
  set_false_path -from $tod_inputs
}
