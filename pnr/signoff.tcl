# Sign-off figures per corner, read by check_layout.py

set signoff [open $::env(REPORTS_DIR)/6_signoff.rpt w]

proc signoff_ps {seconds} {
  return [format "%.2f" [expr {$seconds * 1e12}]]
}

# Slack and power per corner
foreach corner $::env(CORNERS) {
  set scene [sta::find_corner $corner]
  puts $signoff "corner $corner setup_worst_slack_ps [signoff_ps [sta::worst_slack_scene $scene max]]"
  puts $signoff "corner $corner setup_tns_ps [signoff_ps [sta::total_negative_slack_scene_cmd $scene max]]"
  puts $signoff "corner $corner hold_worst_slack_ps [signoff_ps [sta::worst_slack_scene $scene min]]"
  puts $signoff "corner $corner hold_tns_ps [signoff_ps [sta::total_negative_slack_scene_cmd $scene min]]"
  report_power -corner $corner > $::env(REPORTS_DIR)/6_power_$corner.rpt
}

# Cells, macros and area
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set other 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  set inst_area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set area [expr {$area + $inst_area}]
  } elseif {$type eq "CORE_SPACER"} {
    continue
  } elseif {[string match CORE* $type] && $type ne "CORE_WELLTAP"} {
    incr cells
    set area [expr {$area + $inst_area}]
  } else {
    incr other
    set area [expr {$area + $inst_area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $signoff "standard_cells $cells"
puts $signoff "macros $macros"
puts $signoff "physical_cells $other"
puts $signoff "design_area_um2 [format %.1f $area]"
puts $signoff "core_area_um2 [format %.1f $core_area]"
puts $signoff "utilization_percent [format %.2f [expr {100.0 * $area / $core_area}]]"

# Signal nets of two pins or more without a wire
set unrouted 0
set nets 0
foreach net [$block getNets] {
  set type [$net getSigType]
  if {[$net isSpecial] || $type eq "POWER" || $type eq "GROUND"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff "routed_nets $nets"
puts $signoff "unrouted_nets $unrouted"
close $signoff
