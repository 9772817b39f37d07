# limit: 120
# cost: prove 11, cover 3
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

# The second -l turns off the anytime schedule that SymbiYosys asks PDR
# for. That schedule gives up on an output after a slice of wall-clock
# time, so its path and CPU time grew with the load of the machine.
[engines]
prove: abc pdr -l
cover: smtbmc yices

[script]
exec -expect-return 0 -- python3 strip_concurrent.py cpn_prpg.sv cpn_lbist.sv
read_slang --top lbist_signature cpn_pkg.sv tb_prpg_pkg.sv cpn_prpg.sv cpn_lbist.sv lbist_signature.sv
prep -top lbist_signature

[files]
dv/formal/strip_concurrent.py
rtl/common/cpn_pkg.sv
dv/tb/tb_prpg_pkg.sv
rtl/net/cpn_prpg.sv
rtl/net/cpn_lbist.sv
dv/formal/lbist_signature.sv
