# limit: 300
# cost: prove 81, cover 84
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 70
cover: skip 36
multiclock on

# The second -l turns off the anytime schedule that SymbiYosys asks PDR
# for. That schedule gives up on an output after a slice of wall-clock
# time, so its path and CPU time grew with the load of the machine.
[engines]
prove: abc pdr -l
cover: smtbmc yices

[script]
exec -expect-return 0 -- python3 strip_concurrent.py cpn_async_fifo.sv cpn_sync_bit.sv cpn_rst_sync.sv
read_slang cpn_pkg.sv cpn_sync_bit.sv cpn_rst_sync.sv cpn_async_fifo.sv async_fifo.sv --top async_fifo
hierarchy -top async_fifo
proc
flatten
abstract -state -enable g_meta[0].to_read -slice 0 w:u_fifo.g_sync[0].u_wr_to_rd.stages
abstract -state -enable g_meta[0].to_write -slice 0 w:u_fifo.g_sync[0].u_rd_to_wr.stages
abstract -state -enable g_meta[1].to_read -slice 0 w:u_fifo.g_sync[1].u_wr_to_rd.stages
abstract -state -enable g_meta[1].to_write -slice 0 w:u_fifo.g_sync[1].u_rd_to_wr.stages
abstract -state -enable g_meta[2].to_read -slice 0 w:u_fifo.g_sync[2].u_wr_to_rd.stages
abstract -state -enable g_meta[2].to_write -slice 0 w:u_fifo.g_sync[2].u_rd_to_wr.stages
abstract -state -enable wr_req_moving -slice 0 w:u_fifo.u_wr_req_to_rd.stages
abstract -state -enable wr_ping_moving -slice 0 w:u_fifo.u_wr_ping_to_rd.stages
abstract -state -enable wr_echo_moving -slice 0 w:u_fifo.u_wr_echo_to_rd.stages
abstract -state -enable rd_req_moving -slice 0 w:u_fifo.u_rd_req_to_wr.stages
abstract -state -enable rd_ping_moving -slice 0 w:u_fifo.u_rd_ping_to_wr.stages
abstract -state -enable rd_echo_moving -slice 0 w:u_fifo.u_rd_echo_to_wr.stages
prep -top async_fifo
formalff -clk2ff w:step %co:+[CLK] t:$dff %i

[files]
dv/formal/strip_concurrent.py
rtl/common/cpn_pkg.sv
rtl/common/cpn_sync_bit.sv
rtl/common/cpn_rst_sync.sv
rtl/regs/cpn_async_fifo.sv
dv/formal/async_fifo.sv
