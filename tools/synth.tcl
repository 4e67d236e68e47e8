# gatesyn tools/synth.tcl TOP FILE_LIST OUT_DIR CELL_LIMIT CELL_SET GATING
lassign $argv top file_list out_dir cell_limit cell_set gating

# asap7 slow corner, regular vt
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set lib_files [list \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]

foreach lib $lib_files {
  read_liberty $lib
}
read_lef $platform/lef/asap7_tech_1x_201209.lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef

# the platform's list but for the clock gate, which the wrapper instantiates
# half_drive also takes the kit's xp5 and xp67 gates, most of them inverting.
# They absorb the inverter behind each flop's inverted output, which the x1
# and x2 gates, nearly all non-inverting, cannot.
switch -- $cell_set {
  platform {
    set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*}
  }
  half_drive {
    set_dont_use {*x1p*_ASAP7* *xp33_ASAP7* *xp25_ASAP7* *xp2_ASAP7* SDF*}
  }
  default {
    puts stderr "synthesis: unknown cell set '$cell_set'"
    exit 1
  }
}

# sources
set sources {}
set handle [open $file_list]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
    lappend sources $line
  }
}
close $handle

read_rtl -top $top -define CLB_ASAP7 -define SYNTHESIS {*}$sources
set_reset_inputs {trst_n presetn bist_rst_n}
set_design_rules -same_polarity
set_thread_count 8

# enables shared by four or more bits become clock gates in place of a
# multiplexer per bit
if {$gating eq "gated"} {
  set_clock_gating -cells ICGx1_ASAP7_75t_R -min_bits 4
}

link_design $top
read_sdc syn/clb.sdc
synthesize -stages $out_dir/stages

write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_estimate > $out_dir/estimate.txt
report_checks -group_count 20 -format end > $out_dir/endpoints.txt

proc read_text {path} {
  set handle [open $path]
  set text [read $handle]
  close $handle
  return $text
}

proc fail {message} {
  puts stderr "synthesis report: $message"
  exit 1
}

# cell count
set results [read_text $out_dir/results.txt]
if {![regexp -line {^cells\s+(\d+)\s*$} $results -> cell_count]} {
  fail "no cell count in $out_dir/results.txt"
}
if {$cell_count <= $cell_limit} {
  set area_state "within target"
} else {
  set area_state "OVER TARGET"
}
set summary [list [format "%-10s cells %6d, target at most %6d, %s" $top $cell_count $cell_limit $area_state]]

# worst setup path per clock
set required {tck pclk bist_clk func_clk_*}
foreach pattern $required {
  if {[llength [get_clocks $pattern]] == 0} {
    fail "clock $pattern is not defined"
  }
}

# worst setup path of each clock, and the worst crossing path that it captures
# A clock's own paths start at its registers and at the ports timed on it.
# Crossing paths are under their bound in place of the period.
proc path_line {top name report} {
  set text [read_text $report]
  if {![regexp -line {^\s*(-?[0-9.]+)\s+slack \((\w+)\)} $text -> slack state]} {
    return ""
  }
  if {![regexp -line {^Startpoint ([^,\s]+)} $text -> start]
      || ![regexp -line {arrival at ([^,\s]+)} $text -> end]} {
    fail "no start or end point in $report"
  }

  # gates between the launching register or port and the endpoint
  set depth 0
  foreach line [split $text "\n"] {
    if {[regexp {\S+/\w+ -> \w+ \(} $line] && ![regexp {/CLK -> } $line]} {
      incr depth
    }
  }
  return [format "%-10s %-12s slack %9.1f ps (%s), depth %2d, %s -> %s" \
    $top $name $slack $state $depth $start $end]
}

foreach clock [get_clocks *] {
  set name [get_name $clock]
  set report $out_dir/timing_$name.txt
  report_checks -from [get_clocks $name] -to [get_clocks $name] > $report
  set line [path_line $top $name $report]

  set needed 0
  foreach pattern $required {
    if {[string match $pattern $name]} {
      set needed 1
    }
  }
  if {$line eq ""} {
    if {$needed} {
      fail "no timed path to clock $name in $report"
    }
    continue
  }
  lappend summary $line
}

foreach clock [get_clocks *] {
  set name [get_name $clock]
  set others [lsearch -all -inline -not -exact [lmap other [get_clocks *] {get_name $other}] $name]
  set report $out_dir/crossing_$name.txt
  report_checks -from [get_clocks $others] -to [get_clocks $name] > $report
  set line [path_line $top "to $name" $report]
  if {$line ne ""} {
    lappend summary [string map {"slack" "crossing slack"} $line]
  }
}

set handle [open $out_dir/summary.txt w]
foreach line $summary {
  puts $line
  puts $handle $line
}
close $handle
