# PARTS ON A GRID
# The parts of a glue run are set on an even grid of the core in name order, with equal channels
# between them and to the core edge, and fixed before the macro placer runs.
set block [ord::get_db_block]
set core [$block getCoreArea]
set row [lindex [$block getRows] 0]
set site_width [[$row getSite] getWidth]
set row_height [[$row getSite] getHeight]

set parts {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] getName] in $::env(GFH_PART_CELLS) } {
    lappend parts [list [$inst getName] $inst]
  }
}
set parts [lsort -dictionary -index 0 $parts]
set count [llength $parts]
if { $count == 0 } {
  error "no parts to place"
}

set width 0
set height 0
foreach part $parts {
  set master [[lindex $part 1] getMaster]
  set width [expr { max($width, [$master getWidth]) }]
  set height [expr { max($height, [$master getHeight]) }]
}
set columns [expr { int(ceil(sqrt($count))) }]
set rows [expr { int(ceil(double($count) / $columns)) }]
set gap_x [expr { ([$core dx] - $columns * $width) / ($columns + 1) }]
set gap_y [expr { ([$core dy] - $rows * $height) / ($rows + 1) }]
if { $gap_x < [ord::microns_to_dbu 4] || $gap_y < [ord::microns_to_dbu 4] } {
  error "parts leave channels of less than 4 um in the core"
}

set index 0
foreach part $parts {
  set column [expr { $index % $columns }]
  set line [expr { $index / $columns }]
  set x [expr { $gap_x + $column * ($width + $gap_x) }]
  set y [expr { $gap_y + $line * ($height + $gap_y) }]
  set x [expr { [$core xMin] + $x / $site_width * $site_width }]
  set y [expr { [$core yMin] + $y / $row_height * $row_height }]
  set inst [lindex $part 1]
  $inst setOrient R0
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  puts [format "place_parts: %s at %.3f %.3f" [lindex $part 0] [ord::dbu_to_microns $x] \
    [ord::dbu_to_microns $y]]
  incr index
}
