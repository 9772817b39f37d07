rtl/common/cpn_pkg.sv
rtl/common/cpn_tmr_reg.sv
rtl/wrapper/cpn_wrapper_wir.sv
rtl/wrapper/cpn_wrapper_cell.sv
rtl/wrapper/cpn_wrapper.sv
