# gatesyn script: synthesis of one unit for layout, with the RAM wrappers built from macros
#
# Words: top, file list, SDC, output folder, LEF files (a Tcl list), Liberty files
# (standard cells of the slow corner first, since the first sets the time unit, and
# the macros last). Writes the netlist, the equivalence reference and the stages
# folder that the equivalence checker takes as hints.

lassign $argv top file_list sdc out lefs
set libs [lrange $argv 5 end]
if {$top eq "" || $libs eq ""} {
  puts stderr "usage: gatesyn pnr_synth.tcl TOP FILE_LIST SDC OUT_DIR LEFS LIB.."
  exit 2
}
file mkdir $out

# Libraries
foreach lib $libs {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
foreach lef $lefs {
  read_lef $lef
}
set_tie_cells -per_port -z_outputs -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
set_port_buffer BUFx2_ASAP7_75t_R
set_design_rules -same_polarity -keep_tap_names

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

read_rtl -top $top {*}$defines -define LY_RAM_MACROS -ignore_assertions {*}$sources
read_sdc $sdc

# A macro whose word nothing reads stays, so the netlist and the reference have the same boxes
set macros [get_cells -hierarchical -quiet *u_macro]
if {[llength $macros]} {
  set_dont_touch $macros
}
write_reference -all_boxes -findings $out/ref.found $out/ref.v

set_thread_count 4
synthesize -stages $out/stages

write_netlist $out/$top.v
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_design_area > $out/area.txt
report_worst_slack -max > $out/worst_slack.txt
report_checks -path_count 5 > $out/paths.txt
puts "pnr_synth: [string trim [read [open $out/worst_slack.txt]]]"

# rst_n must be timed to the handshake outputs that it holds low
source [file join [file dirname [info script]] reset_outputs.tcl]
set untimed [untimed_reset_outputs $top $out/reset_outputs.txt]
if {[llength $untimed]} {
  puts stderr "pnr_synth: FAIL rst_n is not timed to [join $untimed {, }]"
  exit 1
}
