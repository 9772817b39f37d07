# limit: 300
# cost: prove 1, cover 1
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
exec -expect-return 0 -- python3 strip_concurrent.py cpn_apb_if.sv
read_slang --top apb_answer cpn_pkg.sv cpn_apb_if.sv apb_answer.sv
prep -top apb_answer

[files]
dv/formal/strip_concurrent.py
rtl/common/cpn_pkg.sv
rtl/regs/cpn_apb_if.sv
dv/formal/apb_answer.sv
