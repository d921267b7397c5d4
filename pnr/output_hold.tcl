# Extra hold room on outputs, after global routing
#
# The outputs are repaired once more with their minimum output delay lowered by
# LAYOUT_OUTPUT_HOLD_MARGIN, on the global routes' parasitics, and then get the
# SDC's own values back, so that every later step and report times the real
# constraint. The margin is kept off the inputs because their buffers ran out at
# a global 120 ps. The saved lines lose -add_delay, because with it the lowered
# value stays in force beside the restored one.
set margin $::env(LAYOUT_OUTPUT_HOLD_MARGIN)
set saved_path $::env(OBJECTS_DIR)/output_delays.sdc
write_sdc -no_timestamp $saved_path
set saved [open $saved_path]
set output_delays {}
foreach line [split [read $saved] "\n"] {
  if {[regexp {^set_output_delay \S+ .* -min } $line]} {
    lappend output_delays [string map {" -add_delay" ""} $line]
  }
}
close $saved
if {$output_delays eq ""} {
  error "ly_layout: no minimum output delay to lower"
}

# Repair against the lowered delays
foreach line $output_delays {
  regexp {^set_output_delay (\S+) (.*)$} $line -> delay rest
  eval "set_output_delay [expr {$delay - $margin}] $rest"
}
puts "ly_layout: minimum output delays lowered by $margin ps"
estimate_parasitics -global_routing
repair_timing -hold -setup_margin $::env(SETUP_SLACK_MARGIN) -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent 60

# Back to the SDC
foreach line $output_delays {
  eval $line
}
puts "ly_layout: minimum output delays back to the SDC's"

# Place and route the new buffers
global_route -start_incremental
detailed_placement
global_route -end_incremental
check_placement
write_guides $::env(RESULTS_DIR)/route.guide
estimate_parasitics -global_routing
report_checks -path_delay min -to [all_outputs] -format end
report_checks -path_delay max -to [all_outputs] -format end
report_worst_slack -min
report_worst_slack -max
