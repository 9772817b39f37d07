// Top for coverage points

// Holds one top of the selected configuration with its ports open, so Verilator
// can place the coverage points of that configuration without the testbench
module tb_coverage_top
  import cpn_pkg::*;
  import tb_cfg_pkg::*;
#(
    parameter int CFG_SEL = 0
);

  localparam cpn_cfg_t CFG = tb_cfg(CFG_SEL);

  if (CFG.build == BUILD_FLIGHT) begin : g_top
    cpn_top_flight #(.CFG(CFG)) u_top ();
  end else begin : g_top
    cpn_top_ground #(.CFG(CFG)) u_top ();
  end

endmodule
