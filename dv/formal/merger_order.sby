# limit: 300
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 60

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
exec -expect-return 0 -- python3 strip_concurrent.py cpn_fifo.sv cpn_host_log.sv cpn_resp_merger.sv
read_slang cpn_pkg.sv cpn_fifo.sv cpn_host_log.sv cpn_resp_merger.sv merger_order.sv --top merger_order
prep -flatten -top merger_order
memory_map
opt -fast

[files]
dv/formal/strip_concurrent.py
rtl/common/cpn_pkg.sv
rtl/common/cpn_fifo.sv
rtl/net/cpn_host_log.sv
rtl/net/cpn_resp_merger.sv
dv/formal/merger_order.sv
