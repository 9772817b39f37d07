# limit: 300
# cost: bmc 42, cover 24
# depth: 38 because at full rate the last shift of the second pattern at P F = 60 bits
# (eight bus words) is checked in step 36 (cover task), and two more steps check that
# the register then keeps its value
# The cover task looks for its covers from step 15 on, the earliest step
# at which any of them is reached, to spare the checks of the steps before.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 38
cover: mode cover
cover: depth 38
cover: skip 15

# Bitwuzla checks the 38 steps in less than half of the CPU time of abc bmc3 (75 s
# against 168 s), and Yices reaches the covers in a quarter of Bitwuzla's
[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
exec -expect-return 0 -- python3 strip_concurrent.py cpn_fifo.sv cpn_tmr_reg.sv cpn_node.sv cpn_host_log.sv cpn_prpg.sv cpn_lbist.sv cpn_host_wsp.sv cpn_scan_host.sv cpn_lbist_root.sv cpn_net_root.sv
read_slang --top scan_decompress cpn_pkg.sv tb_prpg_pkg.sv cpn_fifo.sv cpn_tmr_reg.sv cpn_node.sv cpn_host_log.sv cpn_prpg.sv cpn_lbist.sv cpn_host_wsp.sv cpn_scan_host.sv cpn_lbist_root.sv cpn_net_root.sv scan_decompress.sv
prep -top scan_decompress
memory_map

[files]
dv/formal/strip_concurrent.py
rtl/common/cpn_pkg.sv
dv/tb/tb_prpg_pkg.sv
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
dv/formal/scan_decompress.sv
