-f rtl/core.f
rtl/regs/cpn_async_fifo.sv
rtl/regs/cpn_tap.sv
rtl/port/cpn_egress_close.sv
rtl/port/cpn_port_ground.sv
rtl/top/cpn_top_ground.sv
