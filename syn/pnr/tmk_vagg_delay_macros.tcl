# Macro floorplan of tmk_vagg_delay, sourced by the flow before its macro
# placer. The three 256x256 macros of the right-column delay stand side by
# side, the first two back to back, so that every 523-pin edge faces a 24 um
# standard-cell channel, as in the path units of tmk_sgm.

set channel 24.0
set band 30.0

set macros {}
foreach inst [[ord::get_db_block] getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros $inst
  }
}

set core [[ord::get_db_block] getCoreArea]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core_x [expr { [$core xMin] / double($dbu) }]
set core_y [expr { [$core yMin] / double($dbu) }]

set index 0
foreach inst [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros] {
  set width [expr { [[$inst getMaster] getWidth] / double($dbu) }]
  set pair [expr { $index / 2 }]
  set side [expr { $index % 2 }]
  set x [expr { $core_x + $channel + $pair * (2 * $width + $channel) + $side * $width }]
  set orientation [expr { $side ? "MY" : "R0" }]
  place_macro -macro_name [$inst getName] -location [list $x [expr { $core_y + $band }]] \
    -orientation $orientation
  incr index
}
