# limit: 300
# cost: prove 5, cover 36
# The proof is a k-induction of 6 steps on the lemmas of the harness. ABC's
# PDR had not closed it after 300 s.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
exec -expect-return 0 -- python3 strip_concurrent.py cpn_host_log.sv cpn_prpg.sv cpn_lbist.sv cpn_host_wsp.sv cpn_scan_host.sv
read_slang --top decompress_inject cpn_pkg.sv tb_prpg_pkg.sv cpn_host_log.sv cpn_prpg.sv cpn_lbist.sv cpn_host_wsp.sv cpn_scan_host.sv decompress_inject.sv
prep -top decompress_inject

[files]
dv/formal/strip_concurrent.py
rtl/common/cpn_pkg.sv
dv/tb/tb_prpg_pkg.sv
rtl/net/cpn_host_log.sv
rtl/net/cpn_prpg.sv
rtl/net/cpn_lbist.sv
rtl/net/cpn_host_wsp.sv
rtl/net/cpn_scan_host.sv
dv/formal/scan_bus_stimulus.svh
dv/formal/decompress_inject.sv
