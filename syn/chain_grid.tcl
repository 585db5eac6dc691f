# CHAIN GRID
# The four chains of a beamformer or combiner glue run are placed in two rows of two, chain k in
# row k / 2 and column k mod 2, with a cross of channels between them and a band around them for
# the glue and the routes to the ports. Signals cross a chain only vertically on M7, so every chain
# edge faces a channel. Each chain is mirrored so that the left or right edge and the top or bottom
# edge that hold more of its pins face the middle, where the operand nets that go to all four
# chains meet. The grid is centered in the core.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

set chains {}
foreach inst [$block getInsts] {
  if { [$inst isBlock] && [lsearch -exact $::env(GFH_PART_CELLS) [[$inst getMaster] getName]] >= 0 } {
    lappend chains [list [$inst getName] $inst]
  }
}
set chains [lsort -dictionary -index 0 $chains]
if { [llength $chains] != 4 } {
  error "expected 4 chains, found [llength $chains]"
}

set master [[lindex $chains 0 1] getMaster]
set width [$master getWidth]
set height [$master getHeight]
set channel $::env(GFH_CHAIN_CHANNEL)

# PIN EDGES
# A pin counts on the edge nearest to the center of its shapes.
array set edge_pins {left 0 right 0 bottom 0 top 0}
foreach mterm [$master getMTerms] {
  if { [$mterm getSigType] != "SIGNAL" && [$mterm getSigType] != "CLOCK" } {
    continue
  }
  set box [$mterm getBBox]
  set x [expr { ([$box xMin] + [$box xMax]) / 2.0 }]
  set y [expr { ([$box yMin] + [$box yMax]) / 2.0 }]
  set distances [list [list left $x] [list right [expr { $width - $x }]] \
    [list bottom $y] [list top [expr { $height - $y }]]]
  set nearest [lindex [lsort -real -index 1 $distances] 0 0]
  incr edge_pins($nearest)
}
puts "chain pins by edge: left $edge_pins(left) right $edge_pins(right)\
  bottom $edge_pins(bottom) top $edge_pins(top)"

# PLACEMENT
# Placed chains are locked, so the macro placer finds no macro left to place.
set width [expr { double($width) / $dbu }]
set height [expr { double($height) / $dbu }]
set grid_width [expr { 2 * $width + $channel }]
set grid_height [expr { 2 * $height + $channel }]
set left [expr { double([$core xMin]) / $dbu + (double([$core dx]) / $dbu - $grid_width) / 2 }]
set bottom [expr { double([$core yMin]) / $dbu + (double([$core dy]) / $dbu - $grid_height) / 2 }]

set chain 0
foreach entry $chains {
  set row [expr { $chain / 2 }]
  set column [expr { $chain % 2 }]
  set mirror_x [expr { ($column == 0) == ($edge_pins(left) > $edge_pins(right)) }]
  set mirror_y [expr { ($row == 0) == ($edge_pins(bottom) > $edge_pins(top)) }]
  set orientation [lindex {R0 MX MY R180} [expr { 2 * $mirror_x + $mirror_y }]]
  set x [expr { $left + $column * ($width + $channel) }]
  set y [expr { $bottom + $row * ($height + $channel) }]
  place_macro -macro_name [lindex $entry 0] -location [list $x $y] -orientation $orientation
  incr chain
}
