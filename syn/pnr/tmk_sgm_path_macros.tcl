# Macro floorplan of the three upper paths of tmk_sgm, sourced by the flow
# before its macro placer, which then finds every macro placed and leaves them.
#
# Each 256x256 path macro has 523 pins at a 0.144 um pitch on one 84 um edge.
# The macro placer put those edges 8 um from the next macro or at the die edge,
# and the detailed router ran out of memory there. The macros therefore stand
# in back-to-back pairs of columns, as in tmk_lbuf, with every pin edge facing
# a 24 um standard-cell channel that runs the full height of the core. The
# five minimum macros stand in a row in the band above, each with free space
# on its pin side.

set channel 24.0
set band 30.0
set gap 6.0
set stack 5

set path_macros {}
set minimum_macros {}
foreach inst [[ord::get_db_block] getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  if { [string match "u_path_memory.*" [$inst getName]] } {
    lappend path_macros $inst
  } else {
    lappend minimum_macros $inst
  }
}

# RAM row from the instance name
proc tmk_macro_row { inst } {
  regexp {gen_row\\?\[(\d+)\\?\]} [$inst getName] -> row
  return $row
}

proc tmk_place { inst x y mirrored } {
  set orientation [expr { $mirrored ? "MY" : "R0" }]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
}

set core [[ord::get_db_block] getCoreArea]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core_x [expr { [$core xMin] / double($dbu) }]
set core_y [expr { [$core yMin] / double($dbu) }]

# Path memory: rows 0 to 19 in four columns of five, columns 0 and 1 the first
# pair, 2 and 3 the second, the odd column of each pair mirrored
set top 0.0
foreach inst $path_macros {
  set row [tmk_macro_row $inst]
  set master [$inst getMaster]
  set width [expr { [$master getWidth] / double($dbu) }]
  set height [expr { [$master getHeight] / double($dbu) }]
  set column [expr { $row / $stack }]
  set pair [expr { $column / 2 }]
  set side [expr { $column % 2 }]
  set x [expr { $core_x + $channel + $pair * (2 * $width + $channel) + $side * $width }]
  set y [expr { $core_y + $band + ($row % $stack) * ($height + $gap) }]
  tmk_place $inst $x $y $side
  set top [expr { max($top, $y + $height) }]
}

# Minimum memory: one row above the path columns, pins on the left edge
set index 0
foreach inst [lsort -command {apply {{a b} {expr {[tmk_macro_row $a] - [tmk_macro_row $b]}}}} $minimum_macros] {
  set x [expr { $core_x + $channel + $index * 40.0 }]
  set y [expr { $top + $band }]
  tmk_place $inst $x $y 0
  incr index
}
