# limit: 120
# cost: prove 1, cover 1
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
exec -expect-return 0 -- python3 strip_concurrent.py cpn_busy_tree.sv
read_slang --top busy_tree cpn_pkg.sv cpn_busy_tree.sv busy_tree.sv
prep -flatten -top busy_tree

[files]
dv/formal/strip_concurrent.py
rtl/common/cpn_pkg.sv
rtl/net/cpn_busy_tree.sv
dv/formal/busy_tree.sv
