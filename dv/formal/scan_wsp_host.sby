# limit: 300
# cost: prove 6, cover 4
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

# The second -l turns off the anytime schedule that SymbiYosys asks PDR
# for, as in the other host proofs.
[engines]
prove: abc pdr -l
cover: smtbmc yices

[script]
exec -expect-return 0 -- python3 strip_concurrent.py cpn_tmr_reg.sv cpn_node.sv cpn_host_log.sv cpn_prpg.sv cpn_lbist.sv cpn_host_wsp.sv cpn_scan_host.sv
read_slang --top scan_wsp_host cpn_pkg.sv cpn_tmr_reg.sv cpn_node.sv cpn_host_log.sv cpn_prpg.sv cpn_lbist.sv cpn_host_wsp.sv cpn_scan_host.sv scan_wsp_host.sv
prep -top scan_wsp_host

[files]
dv/formal/strip_concurrent.py
rtl/common/cpn_pkg.sv
rtl/common/cpn_tmr_reg.sv
rtl/net/cpn_node.sv
rtl/net/cpn_host_log.sv
rtl/net/cpn_prpg.sv
rtl/net/cpn_lbist.sv
rtl/net/cpn_host_wsp.sv
rtl/net/cpn_scan_host.sv
dv/formal/scan_bus_stimulus.svh
dv/formal/scan_wsp_host.sv
