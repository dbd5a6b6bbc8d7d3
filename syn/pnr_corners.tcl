# Sign-off figures of a routed block, sourced by the flow after its final report

set msv_report [open $::env(REPORTS_DIR)/msv_pnr.rpt w]
set block [ord::get_db_block]

# Cells and area
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master isEndCap] || [string match "TAPCELL*" [$master getName]] } {
    continue
  }
  incr cells
  if { [$master isBlock] } {
    incr macros
  }
}
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_area [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] } {
    continue
  }
  set cell_area [expr { $cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}
puts $msv_report [format "cells %d macros %d area %.1f core %.1f utilization %.1f" \
  $cells $macros $cell_area $core_area [expr { 100.0 * $cell_area / $core_area }]]

# Signal nets with pins but no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $msv_report "unrouted $unrouted"

# Worst slack and failing endpoints per corner
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  puts $msv_report [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
}
puts $msv_report "setup_violations [sta::endpoint_violation_count max]"
puts $msv_report "hold_violations [sta::endpoint_violation_count min]"
close $msv_report

foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -format full_clock_expanded \
    -fields {slew cap fanout} >> $::env(REPORTS_DIR)/msv_pnr_paths.rpt
  report_checks -path_delay min -scenes $corner -format full_clock_expanded \
    -fields {slew cap fanout} >> $::env(REPORTS_DIR)/msv_pnr_paths.rpt
}
