# Layout figures of one unit, read by tools/pnr_check.py. Runs as the flow's
# POST_FINAL_REPORT_TCL hook, on the routed design with extracted parasitics.
set block [ord::get_db_block]
set dbu [[[ord::get_db] getTech] getDbUnitsPerMicron]
set out [open $::env(REPORTS_DIR)/tmk_pnr.rpt w]

# Cell count and area, logic cells only (fill, decap and tap cells have no
# signal pin)
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set signal 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ni {POWER GROUND}} {
      set signal 1
      break
    }
  }
  if {!$signal} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  set cell_area [expr {$cell_area + $area}]
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
puts $out "design [$block getName]"
puts $out "std_cells $cells"
puts $out "macros $macros"
puts $out [format "cell_area_um2 %.1f" $cell_area]
puts $out [format "core_area_um2 %.1f" $core_area]
puts $out [format "utilization_pct %.1f" [expr {100.0 * $cell_area / $core_area}]]

# Worst slack of both checks at both corners
foreach corner {WC BC} {
  foreach {check min_max} {setup -max hold -min} {
    set slack [sta::worst_slack $min_max -corner $corner]
    puts $out [format "%s_wns_%s_ps %.1f" $check $corner $slack]
    set tns [sta::total_negative_slack $min_max -corner $corner]
    puts $out [format "%s_tns_%s_ps %.1f" $check $corner $tns]
  }
}

# Signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted_nets $unrouted"
close $out

# Worst paths of each check at its corner, for the record of a failing unit
set paths $::env(REPORTS_DIR)/tmk_paths.rpt
report_checks -path_delay max -corner WC -group_path_count 5 -format end > $paths
report_checks -path_delay min -corner BC -group_path_count 5 -format end >> $paths
report_checks -path_delay max -corner WC -fields {slew cap fanout} >> $paths
report_checks -path_delay min -corner BC -fields {slew cap fanout} >> $paths
