# limit: 120
# cost: prove 1, cover 1
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

# The second -l turns off the anytime schedule of PDR, whose CPU time
# otherwise follows the load of the machine.
[engines]
prove: abc pdr -l
cover: smtbmc yices

[script]
exec -expect-return 0 -- python3 strip_concurrent.py cpn_tmr_reg.sv cpn_wrapper_wir.sv cpn_wrapper_cell.sv cpn_wrapper.sv
read_slang cpn_pkg.sv cpn_tmr_reg.sv cpn_wrapper_wir.sv cpn_wrapper_cell.sv cpn_wrapper.sv wrapper_update.sv --top wrapper_update
hierarchy -top wrapper_update
proc
flatten
prep -top wrapper_update

[files]
dv/formal/strip_concurrent.py
rtl/common/cpn_pkg.sv
rtl/common/cpn_tmr_reg.sv
rtl/wrapper/cpn_wrapper_wir.sv
rtl/wrapper/cpn_wrapper_cell.sv
rtl/wrapper/cpn_wrapper.sv
dv/formal/wrapper_update.sv
