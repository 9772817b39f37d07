// Bit synchronizer

module cpn_sync_bit #(
    parameter int unsigned STAGES = 2,
    parameter logic RESET_VALUE = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in,
    output logic out
);

  logic [STAGES-1:0] stages;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stages <= {STAGES{RESET_VALUE}};
    else stages <= {stages[STAGES-2:0], in};
  end

  assign out = stages[STAGES-1];

endmodule
