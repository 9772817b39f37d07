// Core wrapper testbench at the parameter ends

// Only rtl/ is counted, so the testbench carries no coverage points
/* verilator coverage_off */

`timescale 1ns / 1ps

module tb_wrapper;

  localparam int SETS = 7;
  localparam longint WATCHDOG_NS = 50_000_000;

  logic clk = 1'b0;
  bit   done   [SETS];
  int   errors [SETS];

  always #5 clk = !clk;

  // One input, no output, no internal chain
  tb_wrapper_env #(
      .NAME("tiny"),
      .INPUTS(1),
      .OUTPUTS(0),
      .CHAINS(0),
      .WBR_CHAINS(1),
      .SAFE_INPUTS(1'b1),
      .SAFE_OUTPUTS(1'b0)
  ) u_tiny (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );

  // WBR chains of 5, 4 and 4 cells
  tb_wrapper_env #(
      .NAME("unequal"),
      .INPUTS(8),
      .OUTPUTS(5),
      .CHAINS(2),
      .WBR_CHAINS(3),
      .SAFE_INPUTS(8'hA6),
      .SAFE_OUTPUTS(5'h0B)
  ) u_unequal (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );

  // One WBR chain per cell
  tb_wrapper_env #(
      .NAME("single_cells"),
      .INPUTS(4),
      .OUTPUTS(3),
      .CHAINS(1),
      .WBR_CHAINS(7),
      .SAFE_INPUTS(4'h9),
      .SAFE_OUTPUTS(3'h5)
  ) u_single_cells (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );

  // The size that the top-level testbench wraps its cores with
  tb_wrapper_env #(
      .NAME("mid"),
      .INPUTS(8),
      .OUTPUTS(5),
      .CHAINS(6),
      .WBR_CHAINS(2),
      .SAFE_INPUTS(8'h5A),
      .SAFE_OUTPUTS(5'h13)
  ) u_mid (
      .clk(clk),
      .done(done[3]),
      .errors(errors[3])
  );

  // 31 internal chains and one WBR chain: 32 WPP channels
  tb_wrapper_env #(
      .NAME("wide"),
      .INPUTS(2),
      .OUTPUTS(1),
      .CHAINS(31),
      .WBR_CHAINS(1),
      .SAFE_INPUTS(2'b10),
      .SAFE_OUTPUTS(1'b1)
  ) u_wide (
      .clk(clk),
      .done(done[4]),
      .errors(errors[4])
  );

  // No output, WBR chains of 2 and 1 cells
  tb_wrapper_env #(
      .NAME("inputs_only"),
      .INPUTS(3),
      .OUTPUTS(0),
      .CHAINS(4),
      .WBR_CHAINS(2),
      .SAFE_INPUTS(3'b011),
      .SAFE_OUTPUTS(1'b0)
  ) u_inputs_only (
      .clk(clk),
      .done(done[5]),
      .errors(errors[5])
  );

  // 64 cells in chains of 13, 13, 13, 13 and 12
  tb_wrapper_env #(
      .NAME("large"),
      .INPUTS(40),
      .OUTPUTS(24),
      .CHAINS(3),
      .WBR_CHAINS(5),
      .SAFE_INPUTS(40'hC3_5A96_0F1E),
      .SAFE_OUTPUTS(24'h7E_81A5)
  ) u_large (
      .clk(clk),
      .done(done[6]),
      .errors(errors[6])
  );

  // Wait for every parameter set, then report
  initial begin
    int total;
    bit all_done;
    do begin
      @(posedge clk);
      all_done = 1'b1;
      foreach (done[k]) all_done &= done[k];
    end while (!all_done);
    total = 0;
    foreach (errors[k]) total += errors[k];
    $display("wrapper unit testbench done: %0d errors", total);
    $finish;
  end

  initial begin
    #(WATCHDOG_NS);
    $display("FAIL wrapper_watchdog (still running after %0d ns)", WATCHDOG_NS);
    $display("wrapper unit testbench done: watchdog");
    $finish;
  end

endmodule
