# limit: 240
# cost: prove 23, cover 5
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 32

# The second -l turns off the anytime schedule that SymbiYosys asks PDR
# for. That schedule gives up on an output after a slice of wall-clock
# time, so its path and CPU time grew with the load of the machine.
[engines]
prove: abc pdr -l
cover: smtbmc yices

[script]
exec -expect-return 0 -- python3 strip_concurrent.py cpn_host_log.sv cpn_prpg.sv cpn_lbist.sv cpn_host_wsp.sv cpn_scan_host.sv
read_slang --top lbist_run cpn_pkg.sv cpn_host_log.sv cpn_prpg.sv cpn_lbist.sv cpn_host_wsp.sv cpn_scan_host.sv lbist_run.sv
prep -top lbist_run

[files]
dv/formal/strip_concurrent.py
rtl/common/cpn_pkg.sv
rtl/net/cpn_host_log.sv
rtl/net/cpn_prpg.sv
rtl/net/cpn_lbist.sv
rtl/net/cpn_host_wsp.sv
rtl/net/cpn_scan_host.sv
dv/formal/lbist_run.sv
