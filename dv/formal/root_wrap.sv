// Wrapper rules of the network root: refusals, the WIR gap and the grown gap

module root_wrap
  import cpn_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 pkt_valid,
    input cpn_pkt_beat_t        pkt,
    input logic                 abort_pattern,
    input logic [PATTERN_W-1:0] logs_done
);

  // Two nodes on an 8-bit bus
  function automatic cpn_cfg_t root_wrap_value();
    cpn_cfg_t cfg;
    cfg = CPN_CFG_DEFAULT;
    cfg.num_nodes = 2;
    cfg.bus_width = 8;
    return cfg;
  endfunction

  localparam cpn_cfg_t CFG = root_wrap_value();
  localparam int unsigned N = CFG.num_nodes;
  localparam int unsigned ENDS = 4;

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

  // Start in reset and offer CONFIG and STREAM packets only, as the
  // dispatcher does: a CONFIG whole and never while a pattern is partly
  // taken, and an abort only between packets
  logic started = 1'b0;
  logic in_config;

  always_ff @(posedge clk) started <= 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_config <= 1'b0;
    else if (pkt_valid && pkt_ready && pkt.desc.ptype == PKT_CONFIG) in_config <= !pkt.eop;
  end

  always_comb begin
    if (!started) assume (!rst_n);
    if (pkt_valid) assume (pkt.desc.ptype inside {PKT_STREAM, PKT_CONFIG});
    if (pkt_valid && in_config) assume (pkt.desc.ptype == PKT_CONFIG);
    if (pkt_valid && pkt.empty) assume (pkt.sop && pkt.eop && !in_config);
    if (pkt_valid && pkt.desc.ptype == PKT_CONFIG) assume (!net_partial);
    if (abort_pattern) assume (!pkt_valid && !in_config);
  end

  // Reference of the CONFIG check: a complete record with an unlisted
  // opcode, a test instruction with C = 1, or a serial instruction on more
  // than one channel or compressed refuses its CONFIG
  logic                    take;
  logic                    config_beat;
  logic                    config_last;
  logic [LEN_W-1:0]        words;
  logic [1:0]              phase;
  logic [4:0]              record_channels;
  logic                    record_bad;
  logic                    bad_so_far;
  logic                    bad_now;
  logic [WIR_W-1:0]        opcode;

  assign take = pkt_valid && pkt_ready;
  assign config_beat = take && !pkt.empty && pkt.desc.ptype == PKT_CONFIG;
  assign config_last = take && pkt.eop && pkt.desc.ptype == PKT_CONFIG;
  assign opcode = pkt.data[27:24];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words <= '0;
      phase <= '0;
      record_channels <= '0;
      record_bad <= 1'b0;
      bad_so_far <= 1'b0;
    end else if (config_last) begin
      words <= '0;
      phase <= '0;
      bad_so_far <= 1'b0;
    end else if (config_beat) begin
      words <= words + LEN_W'(1);
      if (words >= LEN_W'(2)) begin
        phase <= (phase == 2'd2) ? 2'd0 : phase + 2'd1;
        if (phase == 2'd0) record_channels <= pkt.data[14:10];
        if (phase == 2'd1)
          record_bad <= opcode > 4'd7 ||
              (opcode inside {4'd1, 4'd2, 4'd3, 4'd6, 4'd7} && pkt.data[19:16] == 4'd0) ||
              (opcode inside {4'd1, 4'd2, 4'd3} && (record_channels != 5'd0 || pkt.data[20]));
        if (phase == 2'd2) bad_so_far <= bad_so_far || record_bad;
      end
    end
  end

  assign bad_now = bad_so_far || (config_beat && words >= LEN_W'(2) && phase == 2'd2 && record_bad);

  // Patterns of one or two frames of at most two bus words keep the
  // multipliers of the pattern size small for the solver
  always_comb begin
    if (pkt_valid && pkt.desc.ptype == PKT_CONFIG && words == LEN_W'(0))
      assume (pkt.data[15:0] <= 16'd1);
    if (pkt_valid && pkt.desc.ptype == PKT_CONFIG && words == LEN_W'(1))
      assume (pkt.data[12:0] <= 13'd16);
  end

  // Cancel flags of the end markers still due, oldest in bit 0
  logic [ENDS-1:0]            ends_cancel;
  logic [$clog2(ENDS+1)-1:0]  ends_count;
  logic                       end_due;
  logic                       end_sent;
  cpn_net_config_t            bus_config;

  assign bus_config = cpn_net_config_t'(bus_out.payload[$bits(cpn_net_config_t)-1:0]);
  assign end_due = config_last && (words + LEN_W'(!pkt.empty) >= LEN_W'(2));
  assign end_sent = bus_out.kind == NET_CONFIG && bus_config.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ends_cancel <= '0;
      ends_count <= '0;
    end else begin
      logic [ENDS-1:0] queue;
      logic [$clog2(ENDS+1)-1:0] count;
      queue = ends_cancel;
      count = ends_count;
      if (end_sent && count != '0) begin
        queue = queue >> 1;
        count = count - 1'b1;
      end
      if (end_due && count < ENDS) begin
        queue[count] = bad_now;
        count = count + 1'b1;
      end
      ends_cancel <= queue;
      ends_count <= count;
    end
  end

  // What the nodes hold: records taken at the end marker unless it cancels
  logic [N-1:0]            held_active;
  logic [N-1:0][3:0]       held_capture;
  logic [N-1:0][WIR_W-1:0] held_instruction;
  logic [N-1:0]            pend_valid;
  cpn_node_cfg_t           pend_cfg       [N];
  logic                    change;
  logic                    any_test;
  logic [4:0]              capture_max;
  logic [6:0]              idle_left;

  always_comb begin
    change = 1'b0;
    for (int n = 0; n < N; n++) begin
      if (pend_valid[n] && pend_cfg[n].instruction != held_instruction[n]) change = 1'b1;
    end
    any_test = 1'b0;
    capture_max = '0;
    for (int n = 0; n < N; n++) begin
      if (held_active[n] && held_instruction[n] inside {4'd1, 4'd2, 4'd3, 4'd6, 4'd7})
        any_test = 1'b1;
      if (held_active[n] && 5'(held_capture[n]) + 5'd1 > capture_max)
        capture_max = 5'(held_capture[n]) + 5'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_active <= '0;
      held_capture <= '0;
      held_instruction <= '0;
      pend_valid <= '0;
      for (int n = 0; n < N; n++) pend_cfg[n] <= '0;
      idle_left <= '0;
    end else begin
      if (idle_left != '0) idle_left <= idle_left - 7'd1;
      if (bus_out.kind == NET_CONFIG && !bus_config.last && bus_config.node < N) begin
        pend_valid[bus_config.node] <= 1'b1;
        pend_cfg[bus_config.node] <= bus_config.cfg;
      end
      if (end_sent) begin
        pend_valid <= '0;
        if (!bus_config.cancel) begin
          for (int n = 0; n < N; n++) begin
            if (pend_valid[n]) begin
              held_active[n] <= pend_cfg[n].active;
              held_capture[n] <= pend_cfg[n].capture_minus1;
              held_instruction[n] <= pend_cfg[n].instruction;
            end else if (bus_config.clear_others) begin
              held_active[n] <= 1'b0;
            end
          end
          if (change) idle_left <= 7'(WIR_GAP);
        end
      end
      if (bus_out.kind == NET_MARKER && !bus_out.payload[PATTERN_W])
        idle_left <= 7'(capture_max) + 7'(CAPTURE_MARGIN) + (any_test ? 7'(N - 1) : 7'd0);
    end
  end

  // Table in force one edge before
  logic table_held;

  always_ff @(posedge clk) table_held <= started && rst_n && u_root.config_take &&
      u_root.config_refuse;

  localparam int unsigned TABLE_W = 9 * N + 1;

  logic [TABLE_W-1:0] table_before;

  always_ff @(posedge clk) table_before <= TABLE_W'(u_root.node_table);

  always_comb begin
    if (started && rst_n) begin
      // The refusal is known while the last word is offered
      if (pkt_valid && pkt.eop && pkt.desc.ptype == PKT_CONFIG)
        assert (config_refuse == (bad_so_far ||
            (!pkt.empty && words >= LEN_W'(2) && phase == 2'd2 && record_bad)));
      // A refused CONFIG changes no table
      if (table_held) assert (TABLE_W'(u_root.node_table) == table_before);
      // An end marker cancels exactly when its CONFIG was refused
      if (end_sent) assert (ends_count != '0 && bus_config.cancel == ends_cancel[0]);
      if (end_sent && bus_config.cancel) assert (!bus_config.clear_others);
      // Nothing leaves the root in the WIR gap or the capture gap
      if (idle_left != '0) assert (bus_out.kind == NET_IDLE);
      assert (ends_count <= ENDS);
    end
  end

  // Show a refusal and an instruction change. A grown gap needs 21 steps,
  // which took the solver over three minutes, and the unit testbench shows it.
  always_comb begin
    if (started && rst_n) begin
      cover (end_sent && bus_config.cancel);
      cover (end_sent && !bus_config.cancel && change);
    end
  end

endmodule
