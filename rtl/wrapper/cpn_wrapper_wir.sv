// Wrapper instruction register

module cpn_wrapper_wir
  import cpn_pkg::*;
(
    input  logic             clk,
    input  logic             wrstn,
    input  logic             wsi,
    input  logic             select_wir,
    input  logic             shift_wr,
    input  logic             capture_wr,
    input  logic             update_wr,
    output logic             serial_out,
    output logic [WIR_W-1:0] opcode
);

  logic [WIR_W-1:0] shift_stage;
  logic             update_en;
  logic             copies_disagree;

  // Shift stage
  always_ff @(posedge clk or negedge wrstn) begin
    if (!wrstn) shift_stage <= '0;
    else if (select_wir && shift_wr) shift_stage <= {wsi, shift_stage[WIR_W-1:1]};
    else if (select_wir && capture_wr) shift_stage <= opcode;
  end

  assign serial_out = shift_stage[0];

  // Voted update stage
  assign update_en  = select_wir && update_wr;

  cpn_tmr_reg #(
      .T          (logic [WIR_W-1:0]),
      .RESET_VALUE(WIR_W'(WS_BYPASS))
  ) u_update (
      .clk       (clk),
      .rst_n     (wrstn),
      .write_en  (update_en),
      .write_data(shift_stage),
      .value     (opcode),
      .disagree  (copies_disagree)
  );

  // The linter counts the reset in disable iff as a synchronous use
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk) disable iff (!wrstn) !update_en |=> $stable(opcode))
  else $error("cpn_wrapper_wir: instruction changed without select_wir and update_wr");
  assert property (@(posedge clk) disable iff (!wrstn) update_en |=> opcode == $past(shift_stage))
  else $error("cpn_wrapper_wir: update not taken by the instruction");
  assert property (@(posedge clk) disable iff (!wrstn) copies_disagree |=> !copies_disagree)
  else $error("cpn_wrapper_wir: instruction copies still disagree");
  // verilator lint_on SYNCASYNCNET

endmodule
