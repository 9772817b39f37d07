// Reset synchronizer

module cpn_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  // Assert at once, release after STAGES edges of clk
  // The last stage drives asynchronous resets and the disable condition of
  // assertions, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  logic [STAGES-1:0] stages;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) stages <= '0;
    else stages <= {stages[STAGES-2:0], 1'b1};
  end

  assign rst_n_out = stages[STAGES-1];

endmodule
