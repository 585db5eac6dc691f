# CLOCK CROSSINGS
# Every path from one clock to another must take a maximum and a minimum delay of the constraint
# file. A crossing path that is timed by the clock edges instead has no bound, and its endpoint is
# counted as open. The bounded paths are grouped by the register they start from, without bit
# indices, and each group gives its worst slack of each delay at each corner.
proc crossing_group { path } {
  set start [get_full_name [get_property $path startpoint]]
  regsub {/[^/]+$} $start {} start
  regsub {\$.*$} $start {} start
  regsub {(\[[0-9]+\])+$} $start {} start
  return $start
}

# Writes one line per group and the open endpoints to the channel, and returns the worst maximum
# and minimum delay slack of all groups ("none" without a crossing) and the open count.
proc crossing_check { channel } {
  set clocks [lsort [lmap clock [all_clocks] { get_name $clock }]]
  array set worst {max "" min ""}
  array unset open
  foreach source $clocks {
    foreach target $clocks {
      if { $source eq $target } {
        continue
      }
      array unset slack
      array unset ends
      array unset count
      foreach delay {max min} {
        foreach corner {WC BC} {
          foreach path [find_timing_paths -from [get_clocks $source] -to [get_clocks $target] \
            -path_delay $delay -corner $corner -group_path_count 1000000 -endpoint_path_count 1] {
            set end [get_full_name [get_property $path endpoint]]
            if { ![$path is_path_delay] } {
              set open($end) "$source $target [get_full_name [get_property $path startpoint]]"
              continue
            }
            set group [crossing_group $path]
            set value [get_property $path slack]
            set key $group,$delay,$corner
            if { ![info exists slack($key)] || $value < $slack($key) } {
              set slack($key) $value
            }
            if { ![info exists ends($group,$end)] } {
              set ends($group,$end) 1
              incr count($group)
            }
            if { $worst($delay) eq "" || $value < $worst($delay) } {
              set worst($delay) $value
            }
          }
        }
      }
      set groups [lsort -unique [lmap key [array names slack] { lindex [split $key ,] 0 }]]
      foreach group $groups {
        set figures {}
        foreach delay {max min} {
          foreach corner {WC BC} {
            set key $group,$delay,$corner
            lappend figures [expr { [info exists slack($key)] ? [format %.1f $slack($key)] : "none" }]
          }
        }
        puts $channel [format "crossing %s to %s from %s max_wc %s max_bc %s min_wc %s min_bc %s\
          endpoints %d" $source $target $group {*}$figures $count($group)]
      }
    }
  }

  # The reset flags and echoes of the crossing FIFOs must take their bound, since the FIFO relies
  # on a flag arriving ahead of the pointer jump it announces. A flag flop that no bounded path
  # reaches is open.
  foreach cell [get_cells -quiet -hierarchical *_peer_*_sync.meta_r*] {
    set bounded 0
    foreach path [find_timing_paths -to $cell -path_delay max -group_path_count 10 \
      -endpoint_path_count 1] {
      if { [$path is_path_delay] } {
        set bounded 1
      }
    }
    if { !$bounded } {
      set open([get_full_name $cell]) "flag without bound"
    }
  }

  foreach end [lsort [array names open]] {
    puts $channel "crossing open $open($end) to $end"
  }
  puts $channel "crossing open_endpoints [array size open]"
  set result {}
  foreach delay {max min} {
    lappend result [expr { $worst($delay) eq "" ? "none" : [format %.1f $worst($delay)] }]
  }
  return [lappend result [array size open]]
}

# CLOCK PATHS
# The search gives the worst path of each path group. The crossing paths form a group of their
# own and are reported apart, so the figures of a clock leave them out.
proc clock_paths { args } {
  set paths {}
  foreach path [find_timing_paths {*}$args] {
    if { ![$path is_path_delay] } {
      lappend paths $path
    }
  }
  return $paths
}

# Worst slack of the clock paths that a search finds, empty when it finds none
proc clock_worst { args } {
  set slack ""
  foreach path [clock_paths {*}$args] {
    set value [get_property $path slack]
    if { $slack eq "" || $value < $slack } {
      set slack $value
    }
  }
  return $slack
}
