# gatesyn script: synthesis of one build (or one unit) at the slow corner
#
# Words: top, file list, SDC, report folder, form, LEF files (a Tcl list), Liberty
# files (standard cells first, since the first sets the time unit, then the macros).
# The run ends with exit code 1 when setup slack is negative or a report can't be read.
#
# Form "macros" is the one layout takes: LY_RAM_MACROS is defined, so every wrapper
# over 4,096 bits is built from the platform's macros and the smaller ones from
# flip-flops, as pnr_synth.tcl reads them. Form "boxes" keeps every RAM wrapper a
# black box, named by its parameters (ly_ram_1r1w__<hash>). Boxes have no area and
# paths to and from them have no timing tables, so the timing check leaves them out.
# The layout estimate guesses them and is printed, not gated.

lassign $argv top file_list sdc out form lefs
set libs [lrange $argv 6 end]
if {$top eq "" || $libs eq "" || $form ni {boxes macros}} {
  puts stderr "usage: gatesyn synth.tcl TOP FILE_LIST SDC OUT_DIR boxes|macros LEFS LIB.."
  exit 2
}
file mkdir $out

proc fail {message} {
  puts stderr "synth: FAIL $message"
  exit 1
}

# Libraries
foreach lib $libs {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
foreach lef $lefs {
  read_lef $lef
}

# Sources from the file list, paths relative to the list
set list_dir [file dirname [file normalize $file_list]]
set channel [open $file_list]
set sources {}
set defines {}
foreach line [split [read $channel] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  if {[regexp {^\+define\+(.+)$} $line -> name]} {
    lappend defines -define $name
    continue
  }
  lappend sources [file join $list_dir $line]
}
close $channel

set_design_rules -same_polarity
if {$form eq "macros"} {
  read_rtl -top $top {*}$defines -define LY_RAM_MACROS -ignore_assertions {*}$sources
} else {
  read_rtl -top $top {*}$defines -blackbox ly_ram_1r1w -blackbox ly_ram_1rw -boxes_by_parameters {*}$sources
}
read_sdc $sdc

# Keep every macro, as layout does, so that the area counts the tiles a wrapper leaves unread
set macros [get_cells -hierarchical -quiet *u_macro]
if {[llength $macros]} {
  set_dont_touch $macros
}

# Buffer every net that reaches 16 or more data pins of registers and macros
# here, as layout will. Left unbuffered, one gate drove the read enables of 48
# register-file macros of a context bank and took 870 to 1,670 ps of the path.
set_layout_estimate -figures {pin_trees 16}

set_thread_count 4
synthesize

# Reports
write_netlist $out/$top.v
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_design_area > $out/area.txt
report_estimate > $out/estimate.txt
report_checks -path_count 20 -format end > $out/endpoints.txt
report_checks -path_count 5 > $out/paths.txt
report_worst_slack -max > $out/worst_slack.txt

# Check the reports
proc read_report {name} {
  set channel [open $name]
  set text [read $channel]
  close $channel
  return $text
}

if {![regexp {worst slack\s+(-?[0-9]+(\.[0-9]+)?)} [read_report $out/worst_slack.txt] -> slack]} {
  fail "no worst slack in $out/worst_slack.txt"
}
if {![regexp {area\s+([0-9]+(\.[0-9]+)?)} [read_report $out/area.txt] -> area]} {
  fail "no area in $out/area.txt"
}
set results_text [read_report $out/results.txt]
if {![regexp {(?n)^cells\s+([0-9]+)$} $results_text -> cells]
    || ![regexp {(?n)^registers\s+([0-9]+)$} $results_text -> registers]} {
  fail "no cell or register count in $out/results.txt"
}

set starts {}
set ends {}
foreach line [split [read_report $out/paths.txt] "\n"] {
  if {[regexp {^Startpoint (\S+),} $line -> start]} {
    lappend starts $start
  } elseif {[regexp {^Endpoint (\S+), slack (-?[0-9.]+)} $line -> end path_slack]} {
    lappend ends "$end ($path_slack ps)"
  }
}
if {[llength $starts] == 0 || [llength $starts] != [llength $ends]} {
  fail "start and end points in $out/paths.txt don't pair up"
}

# Layout estimate, with wires, clock tree, port buffers and black-box guesses
set estimate_slack none
set estimate_path none
foreach line [split [read_report $out/estimate.txt] "\n"] {
  if {[regexp {^Path from (\S+) to (\S+): .* slack (-?[0-9.]+)$} $line -> from to path_slack]} {
    if {$estimate_slack eq "none" || $path_slack < $estimate_slack} {
      set estimate_slack $path_slack
      set estimate_path "$from -> $to"
    }
  }
}

# Worst path ending in each instance below the top. Every endpoint is reported
# once and sorted by instance here, because a report per instance with -to over
# its cells took 17 minutes of a 29-minute run of the large build.
set units {}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  if {[regexp {^([^.]+)\.} $name -> unit]} {
    dict set units $unit none
  }
}
report_checks -format end -path_count 10000000 > $out/all_endpoints.txt
set channel [open $out/all_endpoints.txt]
while {[gets $channel line] >= 0} {
  if {[regexp {Endpoint (([^./]+)\.\S+), slack (-?[0-9.]+), from (\S+)} $line -> end unit path_slack start]
      && [dict exists $units $unit]} {
    set worst [dict get $units $unit]
    if {$worst eq "none" || $path_slack < [lindex $worst 0]} {
      dict set units $unit [list $path_slack $start $end]
    }
  }
}
close $channel
file delete $out/all_endpoints.txt

# Full paths of the instances within 100 ps of the clock
set unit_lines {}
foreach unit [lsort [dict keys $units]] {
  set worst [dict get $units $unit]
  if {$worst eq "none"} {
    lappend unit_lines [format "%-12s %10s" $unit "no timed path"]
    continue
  }
  lassign $worst path_slack start end
  lappend unit_lines [format "%-12s %10s ps  %s -> %s" $unit $path_slack $start $end]
  if {$path_slack < 100} {
    report_checks -path_count 1 -to [get_pins $end] > $out/path_$unit.txt
  }
}
set channel [open $out/units.txt w]
puts $channel [join $unit_lines "\n"]
close $channel

# Summary
puts "synth: top $top, $form"
puts "synth: cells $cells, of them $registers registers, [llength $macros] macros"
puts "synth: area $area um2"
puts "synth: worst setup slack $slack ps"
foreach start $starts end $ends {
  puts "synth: path $start -> $end"
}
puts "synth: layout estimate slack $estimate_slack ps, $estimate_path"
foreach line $unit_lines {
  puts "synth: unit $line"
}

# rst_n must be timed to the handshake outputs that it holds low
source [file join [file dirname [info script]] reset_outputs.tcl]
set untimed [untimed_reset_outputs $top $out/reset_outputs.txt]
if {[llength $untimed]} {
  fail "rst_n is not timed to [join $untimed {, }]"
}

set summary [format "cells %d, registers %d, macros %d, area %s um2, worst setup slack %s ps" \
  $cells $registers [llength $macros] $area $slack]
if {$slack < 0} {
  fail "$summary, negative at the slow corner"
}
puts "synth: PASS $summary"
