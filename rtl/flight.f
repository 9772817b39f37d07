-f rtl/core.f
rtl/port/cpn_axis_slave.sv
rtl/port/cpn_egress_close.sv
rtl/port/cpn_axis_master.sv
rtl/regs/cpn_apb_if.sv
rtl/top/cpn_top_flight.sv
