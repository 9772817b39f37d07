# limit: 600
# cost: prove 36, cover 4
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

# The second -l turns off the anytime schedule that SymbiYosys asks PDR
# for. That schedule gives up on an output after a slice of wall-clock
# time, so its path and CPU time grew with the load of the machine.
[engines]
prove: abc pdr -l
cover: smtbmc yices

[script]
exec -expect-return 0 -- python3 strip_concurrent.py cpn_repair_bus.sv
read_slang cpn_pkg.sv cpn_repair_bus.sv repair_bus.sv --top repair_bus -G MACROS=9 -G WORD_BITS=2
prep -flatten -top repair_bus

[files]
dv/formal/strip_concurrent.py
rtl/common/cpn_pkg.sv
rtl/mem/cpn_repair_bus.sv
dv/formal/repair_bus.sv
