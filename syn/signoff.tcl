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

# worst slack of the paths that a clock captures, and of every timed path,
# which also takes in the dom_clk insertion delay
foreach corner $::env(CORNERS) {
  foreach {kind name} {max setup min hold} {
    set paths [find_timing_paths -corner $corner -path_delay $kind -to [all_clocks] -sort_by_slack]
    if {[llength $paths]} {
      puts $report [format "%s %s %.2f" $name $corner [get_property [lindex $paths 0] slack]]
    }
    puts $report [format "%s all %s %.2f" $name $corner [worst_slack -$kind -corner $corner]]
  }
}

# dom_clk insertion delay from each source, worst path and its budget
foreach corner $::env(CORNERS) {
  foreach {source clocks} {func_clk dom_func_* bist_clk dom_bist_*} {
    foreach kind {min max} {
      set paths [find_timing_paths -corner $corner -path_delay $kind \
        -from [get_clocks $clocks] -to [get_ports {dom_clk[*]}]]
      if {[llength $paths] == 0} {
        continue
      }
      set path [lindex $paths 0]
      puts $report [format "insertion %s %s %s %.2f" $source $corner $kind [get_property $path arrival]]
      puts $report [format "budget %s %s %s %.2f" $source $corner $kind [get_property $path required]]
    }
  }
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
