# Longyan-LDPC top-level constraints, in picoseconds as the ASAP7 libraries are

# Clock
set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

# Port budgets
#
# Both AXI ports and the interrupt face registered slices of the SoC fabric.
# We give the far side 40% of the period on either edge of the block, so a
# path that runs straight from an input to an output still has 600 ps here.
# The minimum input delay is the clock-to-output of a flip-flop at the fast
# corner (about 35 ps) with no wire after it. The minimum output delay lets the
# far flip-flop hold for 10 ps, the worst of its hold times, with no wire before it.
set_input_delay -clock clk -max 1200 $data_inputs
set_input_delay -clock clk -min 30 $data_inputs
set_output_delay -clock clk -max 1200 [all_outputs]
set_output_delay -clock clk -min -10 [all_outputs]

# Port drive and load
#
# Every port faces a flip-flop of the SoC fabric (DFFHQNx1) and about 20 um of
# wire (3.5 fF). Inputs are driven by that flip-flop through the wire, with
# the slew of a clock-tree leaf at its clock pin, and outputs drive the wire and
# the flip-flop's data pin (0.5 fF).
set_driving_cell -lib_cell DFFHQNx1_ASAP7_75t_R -from_pin CLK -pin QN \
  -input_transition_rise 40 -input_transition_fall 40 [delete_from_list [all_inputs] [get_ports clk]]
set_load 3.5 [delete_from_list [all_inputs] [get_ports clk]]
set_load 4.0 [all_outputs]

# Reset
#
# The synchronous reset comes from the SoC's reset synchronizer with the same
# budgets as data. Its paths to registers are cut, because before placement
# it is still one unbuffered net that reaches every control flip-flop. Its
# paths to outputs are timed, since the reset holds every handshake output of
# both ports low.
set_input_delay -clock clk -max 1200 [get_ports rst_n]
set_input_delay -clock clk -min 30 [get_ports rst_n]
set_false_path -from [get_ports rst_n] -to [all_registers]
