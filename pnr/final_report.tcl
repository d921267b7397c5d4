# Layout figures of one run, for the report check (check_reports.py)
set path $::env(REPORTS_DIR)/ly_layout.rpt
set report [open $path w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

puts $report "\[design\]"
puts $report "name $::env(DESIGN_NAME)"

# Worst slack per corner, in ps, after extraction
puts $report "\n\[timing\]"
foreach corner $::env(CORNERS) {
  puts $report [format "setup %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "hold %s %.1f" $corner [worst_slack -min -corner $corner]]
}

# Signal nets with two or more pins and no wire
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {"[$net getWire]" eq "NULL"} {
    incr unrouted
  }
}
puts $report "\n\[routing\]"
puts $report "nets $signal_nets"
puts $report "unrouted $unrouted"

# Cell area without fillers, against the core
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] eq "CORE_SPACER"} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] ne "CORE_WELLTAP"} {
    incr cells
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $report "\n\[area\]"
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "cell_area %.1f" $cell_area]
puts $report [format "core_area %.1f" $core_area]
puts $report [format "utilization %.1f" [expr {100.0 * $cell_area / $core_area}]]
close $report
puts "ly_layout: figures in $path"
