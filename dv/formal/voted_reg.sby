# limit: 120
# cost: prove 1, cover 1
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
exec -expect-return 0 -- python3 strip_concurrent.py cpn_tmr_reg.sv
read_slang cpn_tmr_reg.sv voted_reg.sv --top voted_reg
hierarchy -top voted_reg
proc
flatten
abstract -state -enable upset_a w:u_reg.copy_a
abstract -state -enable upset_b w:u_reg.copy_b
abstract -state -enable upset_c w:u_reg.copy_c
prep -top voted_reg

[files]
dv/formal/strip_concurrent.py
rtl/common/cpn_tmr_reg.sv
dv/formal/voted_reg.sv
