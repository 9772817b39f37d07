# limit: 1200
# cost: prove 35, cover 1
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
exec -expect-return 0 -- python3 strip_concurrent.py cpn_fifo.sv cpn_crc32.sv cpn_egress_close.sv cpn_port_ground.sv
read_slang --top ground_egress_hold cpn_pkg.sv cpn_fifo.sv cpn_crc32.sv cpn_egress_close.sv cpn_port_ground.sv ground_egress_hold.sv
prep -top ground_egress_hold

[files]
dv/formal/strip_concurrent.py
rtl/common/cpn_pkg.sv
rtl/common/cpn_fifo.sv
rtl/framer/cpn_crc32.sv
rtl/port/cpn_egress_close.sv
rtl/port/cpn_port_ground.sv
dv/formal/ground_egress_hold.sv
