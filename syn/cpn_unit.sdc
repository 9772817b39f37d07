# Constraints of a unit laid out alone (times in picoseconds)

# Clock: fabric at 320 MHz
create_clock -name clk -period 3125 [get_ports clk]

# Ports are timed against a virtual copy of clk with no latency, as at the
# tops
create_clock -name clk_io -period 3125

# Setup keeps 60 ps for jitter and the estimate of wires, hold 20 ps, as at
# the tops
set_clock_uncertainty -setup 60 [get_clocks {clk clk_io}]
set_clock_uncertainty -hold 20 [get_clocks {clk clk_io}]

# Every other port belongs to the fabric clock. A unit sits between
# registers of its neighbours, so a third of the cycle is left to them.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_io -max 1000 $data_inputs
set_input_delay -clock clk_io -min 50 $data_inputs
set_output_delay -clock clk_io -max 1000 [all_outputs]
set_output_delay -clock clk_io -min 50 [all_outputs]

# The reset asserts asynchronously and is released by the synchronizer of
# the top, which a unit does not hold, so its port path is not timed
set_false_path -from [get_ports rst_n]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R [all_inputs]

# Design rules, as at the tops
set_max_transition 320 [current_design]
set_max_capacitance 25 [current_design]
set_max_fanout 16 [current_design]
