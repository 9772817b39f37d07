# limit: 120
# cost: prove 1, cover 1
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 14

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
exec -expect-return 0 -- python3 strip_concurrent.py cpn_dispatch.sv
read_slang cpn_pkg.sv cpn_dispatch.sv net_owner.sv --top net_owner
prep -flatten -top net_owner

[files]
dv/formal/strip_concurrent.py
rtl/common/cpn_pkg.sv
rtl/framer/cpn_dispatch.sv
dv/formal/net_owner.sv
