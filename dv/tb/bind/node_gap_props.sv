// Quiet bus after a capture or abort marker, as each node sees it

module cpn_node_gap_props
  import cpn_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input cpn_net_bus_t  bus_in,
    input cpn_node_cfg_t cfg
);

  cpn_net_marker_t       marker;
  logic            [4:0] gap_left;

  // Nothing follows a capture marker for C + K cycles of this node's window,
  // and an abort marker for K
  assign marker = cpn_net_marker_t'(bus_in.payload[$bits(cpn_net_marker_t)-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_left <= '0;
    end else if (bus_in.kind == NET_MARKER) begin
      if (marker.pattern_abort || !cfg.active) gap_left <= 5'(CAPTURE_MARGIN);
      else gap_left <= 5'(cfg.capture_minus1) + 5'd1 + 5'(CAPTURE_MARGIN);
    end else if (gap_left != '0) begin
      gap_left <= gap_left - 5'd1;
    end
  end

  node_marker_gap :
  assert property (@(posedge clk) disable iff (!rst_n) gap_left != '0 |-> bus_in.kind == NET_IDLE)
  else $error("cpn_node: bus word inside the gap after a marker");

  node_marker_seen : cover property (@(posedge clk) disable iff (!rst_n)
      gap_left == 5'd1 && cfg.active);

endmodule

bind cpn_node cpn_node_gap_props u_node_gap_props (.*);
