// Known control outputs after reset

`timescale 1ps / 1ps

module cpn_known_check #(
    parameter string NAME = "outputs",
    parameter int unsigned WIDTH = 1,
    parameter int unsigned RELEASE_CYCLES = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] signals
);

  int unsigned released;
  longint unsigned checked;
  int unsigned errors;

  // Count edges since the reset release, and restart at every reset
  always @(posedge clk or negedge rst_n) begin
    if (rst_n !== 1'b1) released <= 0;
    else if (released < RELEASE_CYCLES) released <= released + 1;
  end

  // Check every bit once the synchronized reset has been released
  always @(negedge clk) begin
    if (rst_n === 1'b1 && released >= RELEASE_CYCLES) begin
      checked++;
      if ($isunknown(signals)) begin
        errors++;
        if (errors <= 10) $error("%s: unknown bits %b at %0t", NAME, signals, $time);
      end
    end
  end

  final begin
    if (checked == 0) $error("%s: no cycle out of reset was checked", NAME);
    else $display("%s: %0d cycles out of reset checked, %0d with unknown bits", NAME, checked, errors);
  end

endmodule
