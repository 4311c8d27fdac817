# Unit sign-off figures

set unit_report [file join $::env(REPORTS_DIR) 6_unit.rpt]
set report_file [open $unit_report w]

# Count cells, macros and area, leaving out fillers and taps
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cell_count 0
set macro_count 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type eq "BLOCK"} {
    incr macro_count
  } elseif {$type eq "CORE"} {
    incr cell_count
  } else {
    continue
  }
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  set cell_area [expr {$cell_area + $width * $height}]
}
puts $report_file "cells $cell_count"
puts $report_file "macros $macro_count"
puts $report_file [format "area %.1f" $cell_area]

# Count signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
    puts $report_file "unrouted [$net getName]"
  }
}
puts $report_file "unrouted_nets $unrouted"

# Worst setup and hold slack at each corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $report_file [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
}
close $report_file
puts "unit report written to $unit_report"
