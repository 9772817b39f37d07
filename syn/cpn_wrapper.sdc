# Core wrapper constraints (times in picoseconds)

# Clock: WRCK is the fabric clock at 320 MHz
create_clock -name clk -period 3125 [get_ports clk]

# Ports are timed against a virtual copy of clk with no latency, as at the
# tops and the units
create_clock -name clk_io -period 3125

# Setup keeps 60 ps for jitter and the estimate of wires, hold 20 ps, as at
# the tops
set_clock_uncertainty -setup 60 [get_clocks {clk clk_io}]
set_clock_uncertainty -hold 20 [get_clocks {clk clk_io}]

# The WPP paths to and from the internal chains pass through the wrapper
# without a register. Each side of the wrapper keeps 1,200 ps: the host's
# registers and the wires of the chip before the WPP and the WSP, and the
# core's logic behind its terminals. That leaves 665 ps of the cycle to a
# path through the wrapper, and 1,865 ps from a wrapper register to an
# output. The tops' scan and WSP ports take the other side of the same split
# (900 ps in the top and 300 ps of wires), which syn/check_sdc_budget.py
# adds up.
#
# Every input comes from a register of the host, the core or a neighbouring
# core on the same clock tree as the wrapper, so it changes no earlier than
# that register's clock-to-output delay after the tree latency (some 180 ps
# at WC in this layout). The minimum input delay is 200 ps. With the 50 ps of
# the tops, each of the 512 boundary cells that captures its pin missed hold
# by up to 120 ps against the virtual clock, and the layout ran out of hold
# buffers at -112 ps.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_io -max 1200 $data_inputs
set_input_delay -clock clk_io -min 200 $data_inputs
set_output_delay -clock clk_io -max 1200 [all_outputs]
set_output_delay -clock clk_io -min 50 [all_outputs]

# A functional path runs from a register of one core through its wrapper
# (core_out to func_out), the wires of the chip and the wrapper of the next
# core (func_in to core_in) into a register of that core, in one cycle. Of
# the 3,065 ps each core keeps 1,200 ps, each wrapper 180 ps for its boundary
# cell's mux and port buffers, and the wires 300 ps, which leaves 5 ps. Both
# functional sides of the wrapper take 1,685 ps, so a wrapper drives func_out
# by 1,380 ps after the edge, and with the wires it reaches the next func_in
# by 1,680 ps, within the 1,685 ps assumed there.
set_input_delay -clock clk_io -max 1685 [get_ports func_in*]
set_output_delay -clock clk_io -max 1685 [get_ports func_out*]

# The host's registers sample wso and wp_so, and the next wrapper's boundary
# cells sample func_out. Each assumes that its net changes no earlier than
# 200 ps after the edge, as the wrapper's own inputs do.
set_output_delay -clock clk_io -min -180 [get_ports {wso wp_so* func_out*}]

# wrstn is the host's synchronized reset net. It asserts asynchronously, and
# its release comes from the synchronizer of the top through the fabric's
# reset tree, which keeps 1,565 ps of the cycle and the wires 300 ps. The
# release is timed here against the 1,200 ps that are left.
set_input_delay -clock clk_io -max 1865 [get_ports wrstn]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R [all_inputs]

# Design rules, as at the tops
set_max_transition 320 [current_design]
set_max_capacitance 25 [current_design]
set_max_fanout 16 [current_design]
