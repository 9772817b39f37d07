// Voted node configuration against the configuration rules

module node_cfg
  import cpn_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input cpn_net_bus_t bus_in,
    input logic         upset_a,
    input logic         upset_b,
    input logic         upset_c
);

  localparam int unsigned INDEX = 1;

  cpn_net_bus_t    bus_out;
  cpn_node_cfg_t   cfg;
  logic            cfg_disagree;
  cpn_net_config_t record;

  // Upsets replace one copy with any value at an edge (abstract -state in the job)
  cpn_node #(
      .INDEX(INDEX)
  ) u_node (
      .clk(clk),
      .rst_n(rst_n),
      .bus_in(bus_in),
      .bus_out(bus_out),
      .cfg(cfg),
      .cfg_disagree(cfg_disagree)
  );

  // Start in reset, and upset at most one copy at each edge
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    assume ($countones({upset_a, upset_b, upset_c}) <= 1);
  end

  // Reference: keep the last record naming this node since the last end
  // marker, switch to it at the marker, else go inactive on clear_others;
  // an end marker with cancel set drops the record and switches nothing
  cpn_node_cfg_t model_cfg;
  cpn_node_cfg_t model_record;
  logic          model_named;

  assign record = cpn_net_config_t'(bus_in.payload);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_cfg <= '0;
      model_record <= '0;
      model_named <= 1'b0;
    end else if (bus_in.kind == NET_CONFIG) begin
      if (record.last) begin
        model_named <= 1'b0;
        if (record.cancel) model_cfg <= model_cfg;
        else if (model_named) model_cfg <= model_record;
        else if (record.clear_others) model_cfg.active <= 1'b0;
      end else if (record.node == NODE_W'(INDEX)) begin
        model_named <= 1'b1;
        model_record <= record.cfg;
      end
    end
  end

  // Bus one cycle behind
  cpn_net_bus_t bus_before;
  logic         live_before;
  logic         upset_before;

  always_ff @(posedge clk) begin
    bus_before <= bus_in;
    live_before <= started && rst_n;
    upset_before <= upset_a || upset_b || upset_c;
  end

  always_comb begin
    if (started && rst_n) begin
      assert (cfg == model_cfg);
      if (!upset_before) assert (!cfg_disagree);
      if (live_before) assert (bus_out == bus_before);
      else assert (bus_out.kind == NET_IDLE);
    end
  end

  // Show a switch at the end marker, a clear of an unnamed node, a later
  // record winning, and an upset while configured
  always_comb begin
    if (started && rst_n) begin
      cover (cfg.active && cfg.length_minus1 == 16'd7 && cfg.slot_offset == 13'd5);
      cover (model_named && model_record.capture_minus1 == 4'd3 && cfg.active &&
             cfg.capture_minus1 == 4'd9);
      cover (bus_in.kind == NET_CONFIG && record.last && record.clear_others && !model_named &&
             cfg.active);
      cover (cfg_disagree && cfg.active && u_node.u_cfg.copy_b.active == 1'b0);
      cover (bus_in.kind == NET_CONFIG && record.last && record.cancel && model_named &&
             cfg.active);
    end
  end

endmodule
