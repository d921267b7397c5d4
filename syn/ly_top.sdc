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

# Reset
#
# The synchronous reset comes from the SoC's reset synchronizer with the same
# budgets as data. Before placement we time data pins only and cut the reset,
# because it is still one unbuffered net that reaches every control flip-flop.
set_input_delay -clock clk -max 1200 [get_ports rst_n]
set_input_delay -clock clk -min 30 [get_ports rst_n]
set_false_path -from [get_ports rst_n]
