# Layout constraints of one unit or of the top, in picoseconds as the ASAP7 libraries are

# Clock
set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

# Port budgets
#
# A unit's ports get the same budgets as the top's, so a unit that is met here
# leaves the same share of the period to its neighbour. The far side takes 40% of
# the period on either edge. The minimum input delay is the clock-to-output of a
# flip-flop at the fast corner with no wire after it, and the minimum output
# delay lets the far flip-flop hold for 10 ps.
set_input_delay -clock clk -max 1200 $data_inputs
set_input_delay -clock clk -min 30 $data_inputs
set_output_delay -clock clk -max 1200 [all_outputs]
set_output_delay -clock clk -min -10 [all_outputs]

# Reset
#
# The synchronous reset has the budgets of data. Until placement it is one
# unbuffered net to every control flip-flop, so we cut it there and time data
# pins only. The clock-tree step of the layout removes the cut (timing_reset.tcl)
# once the net is buffered, and from then on the reset is timed like data.
set_input_delay -clock clk -max 1200 [get_ports rst_n]
set_input_delay -clock clk -min 30 [get_ports rst_n]
set_false_path -from [get_ports rst_n]
