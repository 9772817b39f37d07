# limit: 300
# cost: prove 5, cover 2
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

# The second -l turns off the anytime schedule that SymbiYosys asks PDR
# for. That schedule gives up on an output after a slice of wall-clock
# time, so its path and CPU time grew with the load of the machine.
[engines]
prove: abc pdr -l
cover: smtbmc yices

[script]
exec -expect-return 0 -- python3 strip_concurrent.py cpn_fifo.sv cpn_tmr_reg.sv cpn_lbist_root.sv cpn_net_root.sv
read_slang cpn_pkg.sv cpn_fifo.sv cpn_tmr_reg.sv cpn_lbist_root.sv cpn_net_root.sv root_cfg.sv --top root_cfg
hierarchy -top root_cfg
proc
flatten
abstract -state -enable upset_table_a w:u_root.u_table.copy_a
abstract -state -enable upset_table_b w:u_root.u_table.copy_b
abstract -state -enable upset_table_c w:u_root.u_table.copy_c
abstract -state -enable upset_geometry_a w:u_root.u_geometry.copy_a
abstract -state -enable upset_geometry_b w:u_root.u_geometry.copy_b
abstract -state -enable upset_geometry_c w:u_root.u_geometry.copy_c
prep -top root_cfg

[files]
dv/formal/strip_concurrent.py
rtl/common/cpn_pkg.sv
rtl/common/cpn_fifo.sv
rtl/common/cpn_tmr_reg.sv
rtl/net/cpn_lbist_root.sv
rtl/net/cpn_net_root.sv
dv/formal/root_cfg.sv
