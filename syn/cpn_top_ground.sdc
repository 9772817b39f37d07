# Ground top constraints (times in picoseconds, as the ASAP7 libraries)

# Clocks: fabric at 320 MHz, TAP at 40 MHz
create_clock -name clk -period 3125 [get_ports clk]
create_clock -name tck -period 25000 [get_ports tck]
set_clock_uncertainty 60 [get_clocks {clk tck}]

# The only crossings are the Gray-coded register FIFOs and their reset flags,
# whose synchronizers take care of timing, so the two clocks are unrelated.
set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks tck]

# Resets assert asynchronously and are released through synchronizers
set_false_path -from [get_ports {rst_n trst_n}]

# Fabric ports
set fabric_inputs [get_ports {tp_in_data* tp_in_valid tp_out_ready otp_req_ready otp_rsp_* scan_out* func_req* raw_rdata* ecc_event*}]
set fabric_outputs [get_ports {tp_in_ready tp_out_data* tp_out_valid otp_req_valid otp_req_addr* scan_in* scan_shift* scan_capture* scan_ce* func_rdata* bist_active* raw_req* repair_word* repair_ready irq_*}]
set_input_delay -clock clk -max 1000 $fabric_inputs
set_input_delay -clock clk -min 50 $fabric_inputs
set_output_delay -clock clk -max 1000 $fabric_outputs
set_output_delay -clock clk -min 50 $fabric_outputs

# TAP ports; TDO changes on the falling edge of TCK
set_input_delay -clock tck -max 8000 [get_ports {tms tdi}]
set_input_delay -clock tck -min 500 [get_ports {tms tdi}]
set_output_delay -clock tck -max 8000 [get_ports {tdo tdo_en}]
set_output_delay -clock tck -min 500 [get_ports {tdo tdo_en}]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R [all_inputs]

# Design rules. They also make synthesis buffer the wide nets to macro pins,
# which it would otherwise leave to layout.
set_max_transition 320 [current_design]
set_max_capacitance 25 [current_design]
set_max_fanout 16 [current_design]
