# limit: 300
# cost: prove 2, cover 9
# The proof is a k-induction of 4 steps (2 suffice) on the lemmas of the
# harness, so its run time follows the CPU time it gets. The cover task fixes
# the packets and looks for every cover in step 27 and later, the earliest
# step of the handover, because the checks of the steps before it took most
# of its time.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40
cover: skip 27

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
exec -expect-return 0 -- python3 strip_concurrent.py cpn_fifo.sv cpn_tmr_reg.sv cpn_lbist_root.sv cpn_net_root.sv
prove: read_slang cpn_pkg.sv cpn_fifo.sv cpn_tmr_reg.sv cpn_lbist_root.sv cpn_net_root.sv root_lbist.sv --top root_lbist
cover: read_slang cpn_pkg.sv cpn_fifo.sv cpn_tmr_reg.sv cpn_lbist_root.sv cpn_net_root.sv root_lbist.sv --top root_lbist -G FIXED_INPUTS=1
prep -flatten -top root_lbist
memory_map

[files]
dv/formal/strip_concurrent.py
rtl/common/cpn_pkg.sv
rtl/common/cpn_fifo.sv
rtl/common/cpn_tmr_reg.sv
rtl/net/cpn_lbist_root.sv
rtl/net/cpn_net_root.sv
dv/formal/root_lbist.sv
