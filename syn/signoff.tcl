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

# worst slack of the paths within each clock, and of every timed path, which
# also takes in the crossings and the dom_clk insertion delay
foreach corner $::env(CORNERS) {
  foreach {kind name} {max setup min hold} {
    set worst {}
    foreach clock [all_clocks] {
      set paths [find_timing_paths -corner $corner -path_delay $kind -from $clock -to $clock]
      foreach path $paths {
        set slack [get_property $path slack]
        if {$worst eq {} || $slack < $worst} {
          set worst $slack
        }
      }
    }
    if {$worst ne {}} {
      puts $report [format "%s %s %.2f" $name $corner $worst]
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

# worst crossing path between unrelated clocks at each corner
# The bounds leave out clock latency, so the arrival is the delay from the
# launching clock pin, and the required time is the bound less the setup or
# recovery time, or the output delay at a port.
proc crossing_clocks {name} {
  if {$name eq "func_clk"} {
    return [get_clocks func_clk_*]
  }
  return [get_clocks $name]
}

set crossings {tck bist_clk pclk bist_clk func_clk bist_clk bist_clk tck bist_clk pclk bist_clk func_clk}
foreach corner $::env(CORNERS) {
  foreach {from to} $crossings {
    set paths [find_timing_paths -corner $corner -path_delay max -sort_by_slack \
      -from [crossing_clocks $from] -to [crossing_clocks $to]]
    if {[llength $paths] == 0} {
      continue
    }
    set path [lindex $paths 0]
    foreach {figure property} {delay arrival limit required slack slack} {
      puts $report [format "crossing %s %s %s %s %.2f" $from $to $corner $figure [get_property $path $property]]
    }
  }
}

# flush request through the engine's flush flag to its synchronizer
# The timer passes a set or clear pin only with these arcs on, so they are
# turned on for this report alone. No other crossing path ends at such a pin.
set ::sta_preset_clear_arcs_enabled 1
foreach corner $::env(CORNERS) {
  foreach from {tck pclk} {
    set paths [find_timing_paths -corner $corner -path_delay max -sort_by_slack \
      -from [get_clocks $from] -to [get_cells *flush_sync*]]
    if {[llength $paths] == 0} {
      continue
    }
    set path [lindex $paths 0]
    foreach {figure property} {delay arrival limit required slack slack} {
      puts $report [format "flush %s %s %s %.2f" $from $corner $figure [get_property $path $property]]
    }
  }
}
set ::sta_preset_clear_arcs_enabled 0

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
