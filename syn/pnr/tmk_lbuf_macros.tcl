# Macro floorplan of tmk_lbuf, sourced by the flow before its macro placer,
# which then finds every macro placed and leaves them.
#
# The ring banks stand in columns with their pins on the left edge. Columns go
# in back-to-back pairs, the right one mirrored, so that every pin edge faces a
# standard-cell channel that runs the full height of the core. Nets between
# banks and to the rotation logic then run along the channels instead of over
# the macros, where the resizer's repeaters would have no row to go to.

set channel 24.0
set band 30.0
set gap 6.0

set agg_macros {}
set census_macros {}
foreach inst [[ord::get_db_block] getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  if { [string match "u_agg_ring.*" [$inst getName]] } {
    lappend agg_macros $inst
  } else {
    lappend census_macros $inst
  }
}

# Bank number and RAM row and column, from the instance name
proc tmk_macro_key { inst } {
  regexp {gen_bank\\?\[(\d+)\\?\].*gen_row\\?\[(\d+)\\?\].*gen_column\\?\[(\d+)\\?\]} \
    [$inst getName] -> bank row column
  return [list $bank $row $column]
}

proc tmk_place { inst x y mirrored } {
  set orientation [expr { $mirrored ? "MY" : "R0" }]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
}

set core [[ord::get_db_block] getCoreArea]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core_x [expr { [$core xMin] / double($dbu) }]
set core_y [expr { [$core yMin] / double($dbu) }]

# Aggregation ring: bank b in pair b mod 8 and tier b / 8, its two RAM
# columns side by side
set pair_x [expr { $core_x + $channel }]
set agg_pairs 8
foreach inst $agg_macros {
  lassign [tmk_macro_key $inst] bank row column
  set master [$inst getMaster]
  set width [expr { [$master getWidth] / double($dbu) }]
  set height [expr { [$master getHeight] / double($dbu) }]
  set pair [expr { $bank % $agg_pairs }]
  set tier [expr { $bank / $agg_pairs }]
  set x [expr { $pair_x + $pair * (2 * $width + $channel) + $column * $width }]
  set y [expr { $core_y + $band + $tier * ($height + $gap) }]
  tmk_place $inst $x $y $column
  set agg_width $width
}
set pair_x [expr { $pair_x + $agg_pairs * (2 * $agg_width + $channel) }]

# Census ring: the RAMs bank by bank in columns of ten
set census_stack 10
set census_keys {}
foreach inst $census_macros {
  lappend census_keys [list {*}[tmk_macro_key $inst] $inst]
}
set index 0
foreach key [lsort -integer -index 0 [lsort -integer -index 1 $census_keys]] {
  set inst [lindex $key 3]
  set master [$inst getMaster]
  set width [expr { [$master getWidth] / double($dbu) }]
  set height [expr { [$master getHeight] / double($dbu) }]
  set stack [expr { $index / $census_stack }]
  set pair [expr { $stack / 2 }]
  set side [expr { $stack % 2 }]
  set x [expr { $pair_x + $pair * (2 * $width + $channel) + $side * $width }]
  set y [expr { $core_y + $band + ($index % $census_stack) * ($height + $gap) }]
  tmk_place $inst $x $y $side
  incr index
}
