// Scan network node

module cpn_node
  import cpn_pkg::*;
#(
    parameter int unsigned INDEX = 0
) (
    input  logic          clk,
    input  logic          rst_n,
    input  cpn_net_bus_t  bus_in,
    output cpn_net_bus_t  bus_out,
    output cpn_node_cfg_t cfg,
    output logic          cfg_disagree
);

  localparam cpn_node_cfg_t CFG_RESET = '0;

  cpn_net_config_t                     record;
  logic                                is_config;
  logic                                is_mine;
  logic                                is_end;
  cpn_node_cfg_t                       pending;
  logic                                pending_valid;
  logic                                cfg_write;
  cpn_node_cfg_t                       cfg_next;
  cpn_net_kind_e                       kind_q;
  logic            [NET_PAYLOAD_W-1:0] payload_q;

  // Bus stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) kind_q <= NET_IDLE;
    else kind_q <= bus_in.kind;
  end

  always_ff @(posedge clk) begin
    payload_q <= bus_in.payload;
  end

  assign bus_out = '{kind: kind_q, payload: payload_q};

  // Decode configuration words
  assign record = cpn_net_config_t'(bus_in.payload);
  assign is_config = (bus_in.kind == NET_CONFIG);
  assign is_mine = is_config && !record.last && (record.node == NODE_W'(INDEX));
  assign is_end = is_config && record.last && !record.cancel;

  // Hold the last record naming this node until any end marker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending_valid <= 1'b0;
    else if (is_config && record.last) pending_valid <= 1'b0;
    else if (is_mine) pending_valid <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending <= CFG_RESET;
    else if (is_mine) pending <= record.cfg;
  end

  // Switch at the end-of-configuration marker
  always_comb begin
    cfg_write = is_end && (pending_valid || record.clear_others);
    cfg_next  = cfg;
    if (pending_valid) cfg_next = pending;
    else cfg_next.active = 1'b0;
  end

  cpn_tmr_reg #(
      .T          (cpn_node_cfg_t),
      .RESET_VALUE(CFG_RESET)
  ) u_cfg (
      .clk       (clk),
      .rst_n     (rst_n),
      .write_en  (cfg_write),
      .write_data(cfg_next),
      .value     (cfg),
      .disagree  (cfg_disagree)
  );

  assert property (@(posedge clk) disable iff (!rst_n) cfg_disagree |=> !cfg_disagree)
  else $error("cpn_node %0d: configuration copies still disagree", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_write |=> cfg == $past(cfg))
  else $error("cpn_node %0d: configuration changed outside the end marker", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) is_config && record.last && record.cancel |=>
      cfg == $past(
      cfg
  ) && !pending_valid)
  else $error("cpn_node %0d: cancelled configuration written", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(bus_in.kind))
  else $error("cpn_node %0d: unknown bus kind", INDEX);

endmodule
