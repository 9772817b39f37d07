# limit: 300
# cost: prove 5, cover 5
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 10

# The second -l turns off the anytime schedule that SymbiYosys asks PDR
# for. That schedule gives up on an output after a slice of wall-clock
# time, so its path and CPU time grew with the load of the machine.
[engines]
prove: abc pdr -l
cover: smtbmc yices

[script]
exec -expect-return 0 -- python3 strip_concurrent.py cpn_tmr_reg.sv cpn_mem_steer.sv cpn_mem_bist_port.sv cpn_mem_wrap.sv
read_slang cpn_pkg.sv cpn_tmr_reg.sv cpn_mem_steer.sv cpn_mem_bist_port.sv cpn_mem_wrap.sv repair_word.sv --top repair_word
hierarchy -top repair_word
proc
flatten
abstract -state -enable upset_word_a w:u_wrap.u_word_reg.copy_a
abstract -state -enable upset_word_b w:u_wrap.u_word_reg.copy_b
abstract -state -enable upset_word_c w:u_wrap.u_word_reg.copy_c
abstract -state -enable upset_modified_a w:u_wrap.u_modified_reg.copy_a
abstract -state -enable upset_modified_b w:u_wrap.u_modified_reg.copy_b
abstract -state -enable upset_modified_c w:u_wrap.u_modified_reg.copy_c
abstract -state -enable upset_state_a w:u_wrap.u_state_reg.copy_a
abstract -state -enable upset_state_b w:u_wrap.u_state_reg.copy_b
abstract -state -enable upset_state_c w:u_wrap.u_state_reg.copy_c
prep -top repair_word

[files]
dv/formal/strip_concurrent.py
rtl/common/cpn_pkg.sv
rtl/common/cpn_tmr_reg.sv
rtl/mem/cpn_mem_steer.sv
rtl/mem/cpn_mem_bist_port.sv
rtl/mem/cpn_mem_wrap.sv
dv/formal/repair_word.sv
