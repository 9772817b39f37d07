# limit: 600
# cost: prove 4, cover 1
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

# The second -l turns off the anytime schedule that SymbiYosys asks PDR
# for. That schedule gives up on an output after a slice of wall-clock
# time, so its path and CPU time grew with the load of the machine.
[engines]
prove: abc pdr -l
cover: smtbmc boolector

[script]
exec -expect-return 0 -- python3 strip_concurrent.py cpn_crc32.sv cpn_egress_close.sv cpn_axis_master.sv
read_slang --top axis_master_hold cpn_pkg.sv cpn_crc32.sv cpn_egress_close.sv cpn_axis_master.sv axis_master_hold.sv
prep -top axis_master_hold

[files]
dv/formal/strip_concurrent.py
rtl/common/cpn_pkg.sv
rtl/framer/cpn_crc32.sv
rtl/port/cpn_egress_close.sv
rtl/port/cpn_axis_master.sv
dv/formal/axis_master_hold.sv
