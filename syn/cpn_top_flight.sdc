# Flight top constraints (times in picoseconds, as the ASAP7 libraries)

# Clock: fabric at 320 MHz, which also runs the AXI4-Stream and APB4 ports
create_clock -name clk -period 3125 [get_ports clk]

# The ports are timed against clk_io, a virtual copy of clk with no
# latency, so their delays count from the clock edge at the clk port. The
# block's own registers see that edge one tree latency (some 350 ps) later,
# so inputs reach them early for hold, which the layout pads with delay
# cells, and outputs leave late for setup.
create_clock -name clk_io -period 3125

# Setup keeps 60 ps for jitter and the estimate of wires. Hold compares
# launch and capture on the same edge, where jitter does not count and the
# tree's skew is timed, so it keeps 20 ps.
set_clock_uncertainty -setup 60 [get_clocks {clk clk_io}]
set_clock_uncertainty -hold 20 [get_clocks {clk clk_io}]

# The reset asserts asynchronously at any time and is released through a
# two-flop synchronizer, so its port path is not timed. The delays below only
# describe the board.
set_input_delay -clock clk_io -max 1000 [get_ports rst_n]
set_input_delay -clock clk_io -min 50 [get_ports rst_n]
set_false_path -from [get_ports rst_n]

# Fabric ports
set fabric_inputs [get_ports {s_axis_tdata* s_axis_tkeep* s_axis_tlast s_axis_tvalid m_axis_tready psel penable pwrite paddr* pwdata* pstrb* pprot* otp_req_ready otp_rsp_* func_req* raw_rdata* ecc_event*}]
set fabric_outputs [get_ports {s_axis_tready m_axis_tdata* m_axis_tkeep* m_axis_tlast m_axis_tvalid pready prdata* pslverr otp_req_valid otp_req_addr* func_rdata* bist_active* raw_req* repair_word* repair_ready irq_*}]
set_input_delay -clock clk_io -max 1000 $fabric_inputs
set_input_delay -clock clk_io -min 50 $fabric_inputs
set_output_delay -clock clk_io -max 1000 $fabric_outputs
set_output_delay -clock clk_io -min 50 $fabric_outputs

# Scan and wrapper serial ports. Each host drives a core wrapper
# (syn/cpn_wrapper.sdc), and a path from a host register through the wrapper
# into its core, or back, must fit one cycle. Of the 3,065 ps that the setup
# uncertainty leaves, the top keeps 900 ps between the clock edge and its
# port, the wires of the chip 300 ps, and the wrapper and its core the
# 1,865 ps behind the wrapper's input delay of 1,200 ps. The way back is
# split alike. For hold, every one of these nets changes no earlier than
# 200 ps after the edge at either end, which the wrapper's inputs assume.
# syn/check_sdc_budget.py adds these budgets up.
set scan_outputs [get_ports {scan_in* scan_shift* scan_capture* scan_ce* wsi* select_wir* shift_wr* capture_wr* update_wr*}]
set scan_inputs [get_ports {scan_out* wso*}]
set_output_delay -clock clk_io -max 2165 $scan_outputs
set_output_delay -clock clk_io -min -180 $scan_outputs
set_input_delay -clock clk_io -max 2165 $scan_inputs
set_input_delay -clock clk_io -min 200 $scan_inputs

# wrstn is the synchronized fabric reset, which the wrappers' registers must
# see released within the cycle as the hosts' own registers do. It reaches
# the ports through the reset tree of the whole fabric, so the top keeps
# 1,565 ps of the cycle for it, the wires 300 ps, and the wrapper 1,200 ps
# to its registers.
set_output_delay -clock clk_io -max 1500 [get_ports wrstn*]
set_output_delay -clock clk_io -min -180 [get_ports wrstn*]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R [all_inputs]

# Design rules. They also make synthesis buffer the wide nets to macro pins,
# which it would otherwise leave to layout.
set_max_transition 320 [current_design]
set_max_capacitance 25 [current_design]
set_max_fanout 16 [current_design]
