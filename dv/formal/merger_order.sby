# limit: 600
# cost: prove 41, cover 17
# depth: 37 because the FAIL_LOG of a pattern with both hosts failing and both logs full leaves whole by step 36 at full rate (through the marker delay, the size and emit walkers and the read pipeline), so every word of it is checked; the job logs one pattern, and backpressure is checked only within the bound
# The cover task looks for its covers from step 26 on, the earliest step
# at which any of them is reached, to spare the checks of the steps before.
[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 37
cover: mode cover
cover: depth 34
cover: skip 26

# Bitwuzla checks the 37 steps in about a quarter of Boolector's CPU time (84 s
# against 323 s), while Boolector reaches the covers in a seventh of Bitwuzla's
[engines]
prove: smtbmc bitwuzla
cover: smtbmc boolector

[script]
exec -expect-return 0 -- python3 strip_concurrent.py cpn_fifo.sv cpn_host_log.sv cpn_resp_merger.sv
read_slang cpn_pkg.sv cpn_fifo.sv cpn_host_log.sv cpn_resp_merger.sv merger_order.sv --top merger_order
prep -flatten -top merger_order
memory_map
opt -full
opt_dff -sat
opt_clean

[files]
dv/formal/strip_concurrent.py
rtl/common/cpn_pkg.sv
rtl/common/cpn_fifo.sv
rtl/net/cpn_host_log.sv
rtl/net/cpn_resp_merger.sv
dv/formal/merger_order.sv
