# LANE GRID
# The lanes are placed in two rows of four, lane s in row s / 4 and column s mod 4. A lane has its
# pins mostly on its left and bottom edges, so the lanes are mirrored until their left edges face
# two vertical channels in pairs and their bottom edges face the horizontal channel between the
# rows, where the glue is placed. The inner lanes stand back to back across a middle channel, which
# takes the routes between the glue and the ports. The grid is centered in the core.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

set lanes {}
foreach inst [$block getInsts] {
  if { [$inst isBlock] && [[$inst getMaster] getName] == "gfh_sect_lane" } {
    lappend lanes [list [$inst getName] $inst]
  }
}
set lanes [lsort -dictionary -index 0 $lanes]
if { [llength $lanes] != 8 } {
  error "expected 8 section lanes, found [llength $lanes]"
}

set master [[lindex $lanes 0 1] getMaster]
set width [expr { double([$master getWidth]) / $dbu }]
set height [expr { double([$master getHeight]) / $dbu }]
set channel $::env(GFH_LANE_CHANNEL)
set gap $::env(GFH_LANE_GAP)

set grid_width [expr { 4 * $width + 2 * $channel + $gap }]
set grid_height [expr { 2 * $height + $channel }]
set left [expr { double([$core xMin]) / $dbu + (double([$core dx]) / $dbu - $grid_width) / 2 }]
set bottom [expr { double([$core yMin]) / $dbu + (double([$core dy]) / $dbu - $grid_height) / 2 }]

# PLACEMENT
# Placed lanes are locked, so the macro placer finds no macro left to place.
set column_x [list $left [expr { $left + $width + $channel }] \
  [expr { $left + 2 * $width + $channel + $gap }] [expr { $left + 3 * $width + 2 * $channel + $gap }]]
set orientations {{R180 MX R180 MX} {MY R0 MY R0}}
set lane 0
foreach entry $lanes {
  set row [expr { $lane / 4 }]
  set column [expr { $lane % 4 }]
  set x [lindex $column_x $column]
  set y [expr { $bottom + $row * ($height + $channel) }]
  place_macro -macro_name [lindex $entry 0] -location [list $x $y] \
    -orientation [lindex $orientations $row $column]
  incr lane
}
