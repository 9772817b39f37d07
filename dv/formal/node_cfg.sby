# limit: 120
# cost: prove 4, cover 1
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 10

# The second -l turns off the anytime schedule that SymbiYosys asks PDR
# for. That schedule gives up on an output after a slice of wall-clock
# time, so its path and CPU time grew with the load of the machine.
[engines]
prove: abc pdr -l
cover: smtbmc yices

[script]
exec -expect-return 0 -- python3 strip_concurrent.py cpn_tmr_reg.sv cpn_node.sv
read_slang cpn_pkg.sv cpn_tmr_reg.sv cpn_node.sv node_cfg.sv --top node_cfg
hierarchy -top node_cfg
proc
flatten
abstract -state -enable upset_a w:u_node.u_cfg.copy_a
abstract -state -enable upset_b w:u_node.u_cfg.copy_b
abstract -state -enable upset_c w:u_node.u_cfg.copy_c
prep -top node_cfg

[files]
dv/formal/strip_concurrent.py
rtl/common/cpn_pkg.sv
rtl/common/cpn_tmr_reg.sv
rtl/net/cpn_node.sv
dv/formal/node_cfg.sv
