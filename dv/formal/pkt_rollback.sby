# limit: 300
# cost: prove 26, cover 1
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

# The second -l turns off the anytime schedule that SymbiYosys asks PDR
# for. That schedule gives up on an output after a slice of wall-clock
# time, so its path and CPU time grew with the load of the machine.
[engines]
prove: abc pdr -l
cover: smtbmc yices

[script]
exec -expect-return 0 -- python3 strip_concurrent.py cpn_fifo.sv cpn_ram_1r1w.sv cpn_pkt_buf.sv
read_slang --top pkt_rollback cpn_pkg.sv cpn_fifo.sv cpn_ram_1r1w.sv cpn_pkt_buf.sv pkt_rollback.sv
prep -top pkt_rollback
memory_map

[files]
dv/formal/strip_concurrent.py
rtl/common/cpn_pkg.sv
rtl/common/cpn_fifo.sv
rtl/common/cpn_ram_1r1w.sv
rtl/framer/cpn_pkt_buf.sv
dv/formal/pkt_rollback.sv
