// Arbitration order and grant bound of the repair bus

module cpn_repair_bus_props
  import cpn_pkg::*;
#(
    parameter int unsigned SRC_W = 3
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [RB_SOURCES-1:0] eligible,
    input logic [RB_SOURCES-1:0] grant,
    input logic [     SRC_W-1:0] last_grant
);

  localparam int unsigned BOUND = RB_SOURCES;

  // Round robin from the source after the last grant
  logic [RB_SOURCES-1:0] expected;
  logic                  found;
  int unsigned           candidate;

  always_comb begin
    expected = '0;
    found = 1'b0;
    for (int step = 1; step <= RB_SOURCES; step++) begin
      candidate = (int'(last_grant) + step) % RB_SOURCES;
      if (!found && eligible[candidate]) begin
        found = 1'b1;
        expected[candidate] = 1'b1;
      end
    end
  end

  // Cycles each eligible source has waited
  logic [3:0] waited[RB_SOURCES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < RB_SOURCES; s++) waited[s] <= '0;
    end else begin
      for (int s = 0; s < RB_SOURCES; s++) begin
        if (eligible[s] && !grant[s]) waited[s] <= waited[s] + 1'b1;
        else waited[s] <= '0;
      end
    end
  end

  repair_bus_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n) grant == expected)
  else $error("cpn_repair_bus: grant out of round-robin order");

  for (genvar s = 0; s < RB_SOURCES; s++) begin : g_source
    repair_bus_grant_bound :
    assert property (@(posedge clk) disable iff (!rst_n) waited[s] < 4'(BOUND))
    else $error("cpn_repair_bus: source %0d waited %0d cycles", s, BOUND);
  end

  repair_bus_collision :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(eligible) >= 2);

endmodule

bind cpn_repair_bus cpn_repair_bus_props #(.SRC_W(SRC_W)) u_bus_props (.*);
