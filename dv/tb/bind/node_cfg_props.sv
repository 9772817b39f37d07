// Configuration switch of a node at the end-of-configuration marker

module cpn_node_props
  import cpn_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            is_end,
    input logic            pending_valid,
    input cpn_node_cfg_t   pending,
    input cpn_net_config_t record,
    input cpn_node_cfg_t   cfg,
    input cpn_net_bus_t    bus_in,
    input cpn_net_bus_t    bus_out
);

  // The last record naming the node wins at the marker, an unnamed node goes
  // inactive only with clear_others
  node_switch_named :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_end && pending_valid |=> cfg == $past(pending))
  else $error("cpn_node: named configuration not taken at the end marker");

  node_switch_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_end && !pending_valid && record.clear_others |=> !cfg.active)
  else $error("cpn_node: clear_others left the node active");

  node_switch_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_end && !pending_valid && !record.clear_others |=> cfg == $past(cfg))
  else $error("cpn_node: unnamed node changed its configuration");

  // One cycle through the node, active or not
  node_bus_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> bus_out.kind == $past(bus_in.kind))
  else $error("cpn_node: bus word not passed on in one cycle");

  node_switch_seen : cover property (@(posedge clk) disable iff (!rst_n) is_end && pending_valid);

endmodule

bind cpn_node cpn_node_props u_node_props (.*);
