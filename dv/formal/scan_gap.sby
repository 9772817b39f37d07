# limit: 300
# cost: bmc 20, cover 22
# depth: 24 because the first gap ends at both nodes with a data word, a CONFIG record
# or an abort marker right behind it by cycle 22 (cover task)
# The cover task looks for its covers from step 17 on, the earliest step
# at which any of them is reached, to spare the checks of the steps before.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 26
cover: skip 17

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
exec -expect-return 0 -- python3 strip_concurrent.py cpn_fifo.sv cpn_tmr_reg.sv cpn_node.sv cpn_lbist_root.sv cpn_net_root.sv
read_slang --top scan_gap cpn_pkg.sv cpn_fifo.sv cpn_tmr_reg.sv cpn_node.sv cpn_lbist_root.sv cpn_net_root.sv scan_gap.sv
prep -top scan_gap
memory_map

[files]
dv/formal/strip_concurrent.py
rtl/common/cpn_pkg.sv
rtl/common/cpn_fifo.sv
rtl/common/cpn_tmr_reg.sv
rtl/net/cpn_node.sv
rtl/net/cpn_lbist_root.sv
rtl/net/cpn_net_root.sv
dv/formal/scan_bus_stimulus.svh
dv/formal/scan_gap.sv
