# figures of the finished layout for the sign-off summary
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

set block [ord::get_db_block]
set physical [find_physical_only_masters]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical [$master getName]] >= 0} {
    continue
  }
  incr cells
  set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set dbu [$block getDbUnitsPerMicron]
puts $report [format "cells %d" $cells]
puts $report [format "area %.1f" [expr {$area / $dbu / $dbu}]]

foreach corner $::env(CORNERS) {
  puts $report [format "setup %s %.2f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "hold %s %.2f" $corner [worst_slack -min -corner $corner]]
}

# signal nets with two or more pins, and those of them that have wires
set nets 0
set routed 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
puts $report "nets $nets"
puts $report "routed $routed"
close $report
