// Self-correcting triple-redundant register

module cpn_tmr_reg #(
    parameter type T = logic [63:0],
    parameter T RESET_VALUE = '0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic write_en,
    input  T     write_data,
    output T     value,
    output logic disagree
);

  // Each copy reloads from the voter unless written, so an upset in one copy
  // is corrected on the next edge. The copies are kept apart in synthesis by
  // the keep attribute and by constraints; see syn/ for the netlist check.
  (* keep = "true" *) T copy_a;
  (* keep = "true" *) T copy_b;
  (* keep = "true" *) T copy_c;
  T voted;

  assign voted = (copy_a & copy_b) | (copy_b & copy_c) | (copy_a & copy_c);
  assign value = voted;
  assign disagree = (copy_a != copy_b) || (copy_b != copy_c);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) copy_a <= RESET_VALUE;
    else copy_a <= write_en ? write_data : voted;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) copy_b <= RESET_VALUE;
    else copy_b <= write_en ? write_data : voted;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) copy_c <= RESET_VALUE;
    else copy_c <= write_en ? write_data : voted;
  end

  assert property (@(posedge clk) disable iff (!rst_n) !write_en |=> value == $past(value))
  else $error("cpn_tmr_reg: voted value changed without a write");
  assert property (@(posedge clk) disable iff (!rst_n) disagree |=> !disagree)
  else $error("cpn_tmr_reg: copies still disagree a cycle after an upset");

endmodule
