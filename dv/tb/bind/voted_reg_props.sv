// Writes of the voted register

module cpn_tmr_reg_props #(
    parameter int unsigned WIDTH = 64
) (
    input logic             clk,
    input logic             rst_n,
    input logic             write_en,
    input logic [WIDTH-1:0] write_data,
    input logic [WIDTH-1:0] value
);

  // A write reaches the voted value at the next edge, whatever one copy holds
  voted_write_taken :
  assert property (@(posedge clk) disable iff (!rst_n) write_en |=> value == $past(write_data))
  else $error("cpn_tmr_reg: write not taken by the voted value");

endmodule

bind cpn_tmr_reg cpn_tmr_reg_props #(.WIDTH($bits(T))) u_tmr_props (.*);
