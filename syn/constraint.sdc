# CLOCKS
# Times are in picoseconds, loads in femtofarads (ASAP7 Liberty units).
set clk_period 1627.604
set mac_period 2560

create_clock -name core_clk -period $clk_period [get_ports i_clk]
set mac_clock_port [get_ports -quiet i_mac_clk]
if { [llength $mac_clock_port] } {
  create_clock -name mac_clk -period $mac_period $mac_clock_port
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

# CLOCK CROSSINGS
# The two clocks have no phase relation, so a path between them is not timed by the clock edges. It
# takes a maximum and a minimum delay on its data path alone, with the clock latency of both ends
# left out. OpenSTA has no set_bus_skew, so the skew of a Gray bus is bounded by its maximum delay
# and a minimum delay of 0 ps. The crossing registers are found by their names in the wrappers and
# by their clocks.
if { [llength $mac_clock_port] } {
  set period(core_clk) $clk_period
  set period(mac_clk) $mac_period
  foreach {source target} {core_clk mac_clk mac_clk core_clk} {
    array unset in_source
    array unset in_target
    foreach cell [all_registers -cells -clock $source] {
      set in_source([get_full_name $cell]) 1
    }
    foreach cell [all_registers -cells -clock $target] {
      set in_target([get_full_name $cell]) 1
    }

    # Gray pointers of the crossing FIFOs and the completion count of the egress, into the first
    # flop of gfh_sync2_bus (meta_r with a bit index). A Gray value is read right only while its
    # bits arrive less than one period of the writing clock apart, since the writer may step again
    # one period later.
    set gray_cells {}
    foreach cell [get_cells -quiet -hierarchical *.meta_r\[*] {
      if { [info exists in_target([get_full_name $cell])] } {
        lappend gray_cells $cell
      }
    }
    if { [llength $gray_cells] } {
      set_max_delay $period($source) -ignore_clock_latency -from [get_clocks $source] \
        -to $gray_cells
      set_min_delay 0 -ignore_clock_latency -from [get_clocks $source] -to $gray_cells
    }

    # Storage of the crossing FIFOs. A word is written at the edge that moves the write pointer,
    # and the read side passes the pointer through two synchronizer flops and one register before
    # it raises valid and reads the word combinationally, so the word has three read periods.
    set storage_cells {}
    foreach cell [get_cells -quiet -hierarchical *.mem_r\[*] {
      if { [info exists in_source([get_full_name $cell])] } {
        lappend storage_cells $cell
      }
    }
    if { [llength $storage_cells] } {
      set_max_delay [expr { 3 * $period($target) }] -ignore_clock_latency -from $storage_cells \
        -to [get_clocks $target]
      set_min_delay 0 -ignore_clock_latency -from $storage_cells -to [get_clocks $target]
    }

    # Reset flags and echoes of the crossing FIFOs, into the first flop of their gfh_sync2. A side
    # launches its pointer jump one period after its flag, and the pointer's minimum is 0 ps, so the
    # flag must arrive within that period less the skew of the two launching flops. Half a period
    # leaves the other half for that skew.
    set flag_cells {}
    set level_cells {}
    foreach cell [get_cells -quiet -hierarchical *.meta_r\$*] {
      set name [get_full_name $cell]
      if { ![info exists in_target($name)] } {
        continue
      }
      if { [string match *_peer_*_sync.meta_r* $name] } {
        lappend flag_cells $cell
      } else {
        lappend level_cells $cell
      }
    }
    if { [llength $flag_cells] } {
      set_max_delay [expr { 0.5 * $period($source) }] -ignore_clock_latency \
        -from [get_clocks $source] -to $flag_cells
      set_min_delay 0 -ignore_clock_latency -from [get_clocks $source] -to $flag_cells
    }

    # Toggle of the pulse synchronizer, into the first flop of its gfh_sync2, which takes a level at
    # any time
    if { [llength $level_cells] } {
      set_false_path -from [get_clocks $source] -to $level_cells
    }
  }
}
