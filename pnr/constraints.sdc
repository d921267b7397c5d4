# Layout constraints of one unit or of the top, in picoseconds as the ASAP7 libraries are

# Clock
set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]

# Port clock
#
# The ports are timed against a virtual clock that stands for the neighbours'
# flip-flops, with the clock-tree latency that they see. That is zero for most
# units. The context banks' own tree reaches its registers after about 400 to
# 470 ps at the slow corner once routed, and a neighbour on the same tree in the
# slice would see about as much, so config.mk gives that unit 525 ps as the late
# latency (LAYOUT_PORT_LATENCY). At the fast corner the same tree takes about
# 0.6 times as long, and the early latency (LAYOUT_PORT_LATENCY_EARLY) stands
# for it. One SDC serves both corners, so the early value also times
# the slow corner's input hold and output setup, which is pessimistic there.
# The early value lies up to 13 ps above the fast corner's soonest arrival in
# the banks' present layout (see config.mk).
# The latency is a source latency, because the flow drops any other latency of a
# virtual clock once the clock tree is built.
set port_latency 0
if {[info exists ::env(LAYOUT_PORT_LATENCY)] && $::env(LAYOUT_PORT_LATENCY) ne ""} {
  set port_latency $::env(LAYOUT_PORT_LATENCY)
}
set port_latency_early $port_latency
if {[info exists ::env(LAYOUT_PORT_LATENCY_EARLY)] && $::env(LAYOUT_PORT_LATENCY_EARLY) ne ""} {
  set port_latency_early $::env(LAYOUT_PORT_LATENCY_EARLY)
}
create_clock -name port_clk -period $clock_period
set_clock_latency -source -late $port_latency [get_clocks port_clk]
set_clock_latency -source -early $port_latency_early [get_clocks port_clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

# Port budgets
#
# A unit's ports get the same budgets as the top's, so a unit that is met here
# leaves the same share of the period to its neighbour. The far side takes 40% of
# the period on either edge. The minimum input delay is the clock-to-output of a
# flip-flop at the fast corner with no wire after it, and the minimum output
# delay lets the far flip-flop hold for 10 ps.
set_input_delay -clock port_clk -max 1200 $data_inputs
set_input_delay -clock port_clk -min 30 $data_inputs
set_output_delay -clock port_clk -max 1200 [all_outputs]
set_output_delay -clock port_clk -min -10 [all_outputs]

# Port drive and load
#
# Every port faces a flip-flop of the neighbour (DFFHQNx1) and about 20 um of
# wire (3.5 fF). Inputs are driven by that flip-flop through the wire, with
# the slew of a clock-tree leaf at its clock pin, and outputs drive the wire and
# the flip-flop's data pin (0.5 fF).
set_driving_cell -lib_cell DFFHQNx1_ASAP7_75t_R -from_pin CLK -pin QN \
  -input_transition_rise 40 -input_transition_fall 40 [delete_from_list [all_inputs] [get_ports clk]]
set_load 3.5 [delete_from_list [all_inputs] [get_ports clk]]
set_load 4.0 [all_outputs]

# Reset
#
# The synchronous reset has the budgets of data. Until placement it is one
# unbuffered net to every control flip-flop, so we cut it there and time the
# rest only. The cut ends at registers, so the reset stays timed to every
# output that it gates. The clock-tree step of the layout removes the cut
# (timing_reset.tcl) once the net is buffered, and from then on the reset is
# timed like data everywhere.
set_input_delay -clock port_clk -max 1200 [get_ports rst_n]
set_input_delay -clock port_clk -min 30 [get_ports rst_n]
set_false_path -from [get_ports rst_n] -to [all_registers]
