# CLOCKS
# Times are in picoseconds, loads in femtofarads (ASAP7 Liberty units).
set clk_period 1628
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

set_input_delay -clock core_clk -max [expr { $io_fraction * $clk_period }] $core_inputs
set_input_delay -clock core_clk -min $input_min $core_inputs
set_output_delay -clock core_clk -max [expr { $io_fraction * $clk_period }] $core_outputs
set_output_delay -clock core_clk -min $output_min $core_outputs

if { [llength $mac_inputs] } {
  set_input_delay -clock mac_clk -max [expr { $io_fraction * $mac_period }] $mac_inputs
  set_input_delay -clock mac_clk -min $input_min $mac_inputs
}
if { [llength $mac_outputs] } {
  set_output_delay -clock mac_clk -max [expr { $io_fraction * $mac_period }] $mac_outputs
  set_output_delay -clock mac_clk -min $output_min $mac_outputs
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
