# limit: 300
# cost: bmc 13, cover 15
# depth: 40 because both hosts update together in step 28 and the next pattern's first
# word reaches the last host in step 34 (cover task), with margin for a window of 4 cycles
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 40

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
exec -expect-return 0 -- python3 strip_concurrent.py cpn_fifo.sv cpn_tmr_reg.sv cpn_node.sv cpn_host_log.sv cpn_prpg.sv cpn_lbist.sv cpn_host_wsp.sv cpn_scan_host.sv cpn_lbist_root.sv cpn_net_root.sv
read_slang --top scan_wsp_net cpn_pkg.sv cpn_fifo.sv cpn_tmr_reg.sv cpn_node.sv cpn_host_log.sv cpn_prpg.sv cpn_lbist.sv cpn_host_wsp.sv cpn_scan_host.sv cpn_lbist_root.sv cpn_net_root.sv scan_wsp_net.sv
prep -top scan_wsp_net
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
dv/formal/scan_wsp_net.sv
