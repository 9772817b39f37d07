// Voted registers of the network root under single upsets

module root_cfg
  import cpn_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 pkt_valid,
    input cpn_pkt_beat_t        pkt,
    input logic                 abort_pattern,
    input logic [PATTERN_W-1:0] logs_done,
    input logic                 upset_table_a,
    input logic                 upset_table_b,
    input logic                 upset_table_c,
    input logic                 upset_geometry_a,
    input logic                 upset_geometry_b,
    input logic                 upset_geometry_c
);

  // Two nodes on an 8-bit bus
  function automatic cpn_cfg_t root_cfg_value();
    cpn_cfg_t cfg;
    cfg = CPN_CFG_DEFAULT;
    cfg.num_nodes = 2;
    cfg.bus_width = 8;
    return cfg;
  endfunction

  localparam cpn_cfg_t CFG = root_cfg_value();

  logic         pkt_ready;
  cpn_net_bus_t bus_out;
  logic         net_partial;
  logic         net_any_active;
  logic         net_drained;
  logic         net_lbist_run;
  logic         lbist_refuse;
  logic         config_refuse;
  logic         done_valid;
  logic [MAX_NODES-1:0] done_map;

  // Upsets replace one copy of a register with any value at an edge
  // (abstract -state in the job)
  cpn_net_root #(
      .CFG(CFG)
  ) u_root (
      .clk(clk),
      .rst_n(rst_n),
      .pkt_valid(pkt_valid),
      .pkt_ready(pkt_ready),
      .pkt(pkt),
      .abort_pattern(abort_pattern),
      .logs_done(logs_done),
      .bus_out(bus_out),
      .net_partial(net_partial),
      .net_any_active(net_any_active),
      .net_drained(net_drained),
      .busy_any(1'b0),
      .lbist_reading(1'b0),
      .net_lbist_run(net_lbist_run),
      .lbist_refuse(lbist_refuse),
      .config_refuse(config_refuse),
      .done_valid(done_valid),
      .done_ready(1'b1),
      .done_map(done_map)
  );

  // Start in reset, upset at most one copy of each register at each edge,
  // and offer CONFIG and STREAM packets only
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    assume ($countones({upset_table_a, upset_table_b, upset_table_c}) <= 1);
    assume ($countones({upset_geometry_a, upset_geometry_b, upset_geometry_c}) <= 1);
    if (pkt_valid) assume (pkt.desc.ptype inside {PKT_STREAM, PKT_CONFIG});
  end

  // The voted values follow the writes alone, so the active flags, the
  // capture windows and the gap derived from them never see an upset
  // Layouts of the Voted registers section: 9N + 1 and 48 bits, and after
  // reset P = 1, F = B, the gap K and every instruction WS_BYPASS
  localparam int unsigned TABLE_W = 9 * CFG.num_nodes + 1;
  localparam int unsigned ANY_ACTIVE_BIT = 5 * CFG.num_nodes;
  localparam int unsigned GEOMETRY_W = 48;

  typedef logic [TABLE_W-1:0] table_t;
  typedef logic [GEOMETRY_W-1:0] geometry_t;

  localparam geometry_t GEOMETRY_RESET = {
    1'b0, 13'(CFG.bus_width), 13'd0, 16'd0, 5'(CAPTURE_MARGIN)
  };

  table_t    table_expected;
  geometry_t geometry_expected;
  logic      table_upset_before;
  logic      geometry_upset_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_expected <= '0;
      geometry_expected <= GEOMETRY_RESET;
    end else begin
      if (u_root.table_write) table_expected <= u_root.table_next;
      if (u_root.geometry_write) geometry_expected <= u_root.op_end.geometry;
    end
  end

  always_ff @(posedge clk) begin
    table_upset_before <= upset_table_a || upset_table_b || upset_table_c;
    geometry_upset_before <= upset_geometry_a || upset_geometry_b || upset_geometry_c;
  end

  always_comb begin
    if (started && rst_n) begin
      assert (u_root.node_table == table_expected);
      assert (u_root.geometry == geometry_expected);
      assert (net_any_active == table_expected[ANY_ACTIVE_BIT]);
      if (!table_upset_before) assert (!u_root.table_disagree);
      if (!geometry_upset_before) assert (!u_root.geometry_disagree);
    end
  end

  // Show a configuration and a capture marker while a copy is upset
  always_comb begin
    if (started && rst_n) begin
      cover (u_root.table_disagree && net_any_active);
      cover (u_root.geometry_disagree && bus_out.kind == NET_MARKER);
    end
  end

endmodule
