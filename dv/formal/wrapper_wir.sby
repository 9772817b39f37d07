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
exec -expect-return 0 -- python3 strip_concurrent.py cpn_tmr_reg.sv cpn_wrapper_wir.sv
read_slang cpn_pkg.sv cpn_tmr_reg.sv cpn_wrapper_wir.sv wrapper_wir.sv --top wrapper_wir
hierarchy -top wrapper_wir
proc
flatten
abstract -state -enable upset_a w:u_wir.u_update.copy_a
abstract -state -enable upset_b w:u_wir.u_update.copy_b
abstract -state -enable upset_c w:u_wir.u_update.copy_c
prep -top wrapper_wir

[files]
dv/formal/strip_concurrent.py
rtl/common/cpn_pkg.sv
rtl/common/cpn_tmr_reg.sv
rtl/wrapper/cpn_wrapper_wir.sv
dv/formal/wrapper_wir.sv
