# limit: 300
# depth: 16 because a CONFIG of one record reaches the chain as an end marker by step 12, so the refusal, the cancel flag, the table and the first cycles of the WIR gap are checked; the solver took over four minutes by step 20
# cost: bmc 18, cover 5
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 14

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
exec -expect-return 0 -- python3 strip_concurrent.py cpn_fifo.sv cpn_tmr_reg.sv cpn_lbist_root.sv cpn_net_root.sv
read_slang cpn_pkg.sv cpn_fifo.sv cpn_tmr_reg.sv cpn_lbist_root.sv cpn_net_root.sv root_wrap.sv --top root_wrap
hierarchy -top root_wrap
proc
flatten
prep -top root_wrap

[files]
dv/formal/strip_concurrent.py
rtl/common/cpn_pkg.sv
rtl/common/cpn_fifo.sv
rtl/common/cpn_tmr_reg.sv
rtl/net/cpn_lbist_root.sv
rtl/net/cpn_net_root.sv
dv/formal/root_wrap.sv
