# Sign-off figures of a routed unit

set report_file [open $::env(REPORTS_DIR)/signoff.rpt w]
set block [ord::get_db_block]

# Count cells and their area
set cell_count 0
set cell_area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master isFiller] || [regexp {^(TAPCELL|FILLER|DECAP)} [$master getName]]} {
    continue
  }
  incr cell_count
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $report_file [format "cells %d" $cell_count]
puts $report_file [format "area %.1f" $cell_area]

# Report slack per corner
foreach corner $::env(CORNERS) {
  puts $report_file [format "setup %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $report_file [format "hold %s %.1f" $corner [worst_slack -min -corner $corner]]
}

# Count signal nets with pins but no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report_file "unrouted $unrouted"
close $report_file
