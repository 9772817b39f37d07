# limit: 300
# cost: bmc 27, cover 14
# depth: 36 because the last shift of the second pattern at F = 12 falls in cycle 30
# and its capture window opens by cycle 32 (cover task), with margin for packet ends
# The cover task looks for its covers from step 21 on, the earliest step
# at which any of them is reached, to spare the checks of the steps before.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 36
cover: mode cover
cover: depth 36
cover: skip 21

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
exec -expect-return 0 -- python3 strip_concurrent.py cpn_fifo.sv cpn_tmr_reg.sv cpn_node.sv cpn_host_log.sv cpn_prpg.sv cpn_lbist.sv cpn_host_wsp.sv cpn_scan_host.sv cpn_lbist_root.sv cpn_net_root.sv
read_slang --top scan_delivery cpn_pkg.sv cpn_fifo.sv cpn_tmr_reg.sv cpn_node.sv cpn_host_log.sv cpn_prpg.sv cpn_lbist.sv cpn_host_wsp.sv cpn_scan_host.sv cpn_lbist_root.sv cpn_net_root.sv scan_delivery.sv
prep -top scan_delivery
memory_map

[files]
dv/formal/strip_concurrent.py
rtl/common/cpn_pkg.sv
rtl/common/cpn_fifo.sv
rtl/common/cpn_tmr_reg.sv
rtl/net/cpn_node.sv
rtl/net/cpn_host_log.sv
rtl/net/cpn_prpg.sv
rtl/net/cpn_lbist.sv
rtl/net/cpn_host_wsp.sv
rtl/net/cpn_scan_host.sv
rtl/net/cpn_lbist_root.sv
rtl/net/cpn_net_root.sv
dv/formal/scan_bus_stimulus.svh
dv/formal/scan_delivery.sv
