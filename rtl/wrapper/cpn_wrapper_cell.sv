// Wrapper boundary cell

module cpn_wrapper_cell #(
    parameter logic SAFE_VALUE = 1'b0
) (
    input  logic clk,
    input  logic wrstn,
    input  logic shift_en,
    input  logic shift_in,
    input  logic capture_en,
    input  logic capture_update,
    input  logic update_en,
    input  logic pin,
    input  logic drive_update,
    input  logic drive_safe,
    output logic shift_out,
    output logic update_value,
    output logic drive
);

  logic shift_stage;
  logic update_stage;

  // Shift stage, data only
  always_ff @(posedge clk) begin
    if (shift_en) shift_stage <= shift_in;
    else if (capture_en) shift_stage <= capture_update ? update_stage : pin;
  end

  // Update stage
  always_ff @(posedge clk or negedge wrstn) begin
    if (!wrstn) update_stage <= SAFE_VALUE;
    else if (update_en) update_stage <= shift_stage;
  end

  // Select the driven value
  always_comb begin
    if (drive_safe) drive = SAFE_VALUE;
    else if (drive_update) drive = update_stage;
    else drive = pin;
  end

  assign shift_out    = shift_stage;
  assign update_value = update_stage;

  // The linter counts the reset in disable iff as a synchronous use
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk) disable iff (!wrstn) !update_en |=> $stable(update_stage))
  else $error("cpn_wrapper_cell: update stage changed without an update");
  assert property (@(posedge clk) !(drive_safe && drive_update))
  else $error("cpn_wrapper_cell: safe and update paths selected together");
  // verilator lint_on SYNCASYNCNET

endmodule
