# limit: 300
# depth: 40 because a pattern with both hosts failing and both logs full leaves whole within 36 cycles of reset (the path from a failing shift through the marker delay, the size and emit walkers and the read pipeline to the last word), and a second pattern starts in the rest
[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 40
cover: mode cover
cover: depth 32

[engines]
prove: abc bmc3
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
