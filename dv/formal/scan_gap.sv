// Quiet bus after each marker at every node of the scan network

`include "scan_bus_stimulus.svh"

module scan_gap
  import cpn_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input cpn_pkt_beat_t                    pkt,
    input logic                             abort_pattern,
    input logic                             logs_behind
);

  // Two nodes
  localparam cpn_cfg_t CFG = scan_net_cfg(2);
  localparam int unsigned N = 2;

  // Run-time sizes are kept small so that patterns end within the proof's reach
  localparam int unsigned MAX_FRAME_BITS = 16;

  logic                                  pkt_valid;
  logic                                  pkt_ready;
  logic                                  net_partial;
  logic                                  net_any_active;
  logic                                  net_drained;
  cpn_net_bus_t                          chain             [N+1];
  cpn_node_cfg_t                         node_cfg          [N];
  logic                                  cfg_disagree      [N];
  cpn_net_marker_t                       marker            [N];
  logic              [              4:0] gap_left          [N];
  logic              [N-1:0]             quiet;

  logic                                  started;
  logic                                  in_packet;
  logic                                  stalled;
  cpn_pkt_beat_t                         held;
  cpn_pkt_desc_t                         packet_desc;
  logic              [              3:0] packet_word;
  logic              [N-1:0]             gap_seen;
  logic              [N-1:0]             long_gap_seen;
  logic              [N-1:0]             abort_seen;
  logic                                  ever_gap = 1'b0;
  logic                                  reset_seen = 1'b0;

  // The merger is free to be two patterns behind in any cycle
  scan_bus_root #(
      .CFG(CFG)
  ) u_bus_root (
      .clk           (clk),
      .rst_n         (rst_n),
      .pkt_valid     (pkt_valid),
      .pkt_ready     (pkt_ready),
      .pkt           (pkt),
      .abort_pattern (abort_pattern),
      .logs_behind   (logs_behind),
      .bus           (chain[0]),
      .net_partial   (net_partial),
      .net_any_active(net_any_active),
      .net_drained   (net_drained)
  );

  for (genvar k = 0; k < N; k++) begin : g_node
    cpn_node #(
        .INDEX(k)
    ) u_node (
        .clk         (clk),
        .rst_n       (rst_n),
        .bus_in      (chain[k]),
        .bus_out     (chain[k+1]),
        .cfg         (node_cfg[k]),
        .cfg_disagree(cfg_disagree[k])
    );
  end

  // Start in reset; rst_n may fall again at any cycle
  scan_reset #(
      .ONCE(1'b0)
  ) u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started)
  );

  // Track the dispatcher's packet framing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
      stalled <= 1'b0;
      held <= '0;
      packet_desc <= '0;
      packet_word <= '0;
    end else begin
      stalled <= pkt_valid && !pkt_ready;
      held <= pkt;
      if (pkt_valid && pkt_ready) begin
        in_packet <= !pkt.eop;
        if (pkt.sop) packet_desc <= pkt.desc;
        packet_word <= pkt.eop ? '0 : packet_word + 4'd1;
      end
    end
  end

  // Offer a word in every cycle but those of an abort, so that words meet
  // markers and gaps as closely as they can
  assign pkt_valid = !abort_pattern;

  // Offer packets as the dispatcher does
  always_comb begin
    if (rst_n) begin
      if (stalled) assume (pkt_valid && pkt == held);
      if (pkt_valid) begin
        assume (pkt.desc.ptype inside {PKT_STREAM, PKT_CONFIG});
        assume (pkt.sop == !in_packet);
        assume (!pkt.empty || (pkt.sop && pkt.eop));
        if (in_packet) assume (pkt.desc == packet_desc);
        if (pkt.sop && pkt.desc.ptype == PKT_CONFIG) assume (!net_partial);
        if (pkt.sop && pkt.desc.ptype == PKT_STREAM) assume (net_any_active);
      end

      // Abort only between packets, in a cycle without a packet word
      if (abort_pattern) assume (!in_packet);

      // Leave free only what sets the gap and the pattern's length: the
      // window, the active flag and node of each record, clear_others, F and
      // P, all small. The root reads no STREAM bit and no descriptor field
      // but the type.
      if (pkt_valid) begin
        assume (pkt.desc.src == SRC_PORT && pkt.desc.ack_req == 1'b0 && pkt.desc.length == '0 &&
                pkt.desc.seq == '0);
        if (pkt.desc.ptype == PKT_STREAM) assume (pkt.data == '0);
      end
      if (pkt_valid && !pkt.empty && pkt.desc.ptype == PKT_CONFIG) begin
        assume (packet_word < 4'd8);
        if (pkt.sop) assume ((pkt.data & ~32'h8000_0003) == '0);
        if (packet_word == 4'd1) assume (pkt.data[31:5] == '0 && pkt.data <= 32'(MAX_FRAME_BITS));
        if (packet_word >= 4'd2 && packet_word % 3 == 2) assume ((pkt.data & ~32'h0007_0103) == '0);
        if (packet_word >= 4'd3 && packet_word % 3 == 0) assume ((pkt.data & ~32'h0003_0001) == '0);
        if (packet_word >= 4'd4 && packet_word % 3 == 1) assume (pkt.data == '0);
      end
    end
  end

  // Nothing follows a capture marker at node k for C_k + K cycles of its
  // window, and an abort marker for K, which is what the scan host's own
  // proof assumes
  for (genvar k = 0; k < N; k++) begin : g_gap
    assign marker[k] = cpn_net_marker_t'(chain[k].payload[$bits(cpn_net_marker_t)-1:0]);

    scan_marker_gap u_gap (
        .clk     (clk),
        .rst_n   (rst_n),
        .bus     (chain[k]),
        .cfg     (node_cfg[k]),
        .quiet   (quiet[k]),
        .gap_left(gap_left[k])
    );

    always_comb begin
      if (rst_n && quiet[k]) assert (chain[k].kind == NET_IDLE);
    end
  end

  // Record what the run reached, for the cover task
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_seen <= '0;
      long_gap_seen <= '0;
      abort_seen <= '0;
    end else begin
      for (int k = 0; k < N; k++) begin
        if (gap_left[k] == 5'd1) gap_seen[k] <= 1'b1;
        if (gap_left[k] == 5'd1 && node_cfg[k].capture_minus1 >= 4'd2) long_gap_seen[k] <= 1'b1;
        if (chain[k].kind == NET_MARKER && marker[k].pattern_abort) abort_seen[k] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gap_left[1] != '0) ever_gap <= 1'b1;
    if (started && !rst_n && ever_gap) reset_seen <= 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      cover (gap_seen[1] && chain[1].kind == NET_DATA);
      cover (long_gap_seen[0] && chain[0].kind == NET_CONFIG);
      cover (abort_seen[1] && chain[1].kind == NET_DATA);
      cover (reset_seen && chain[1].kind == NET_IDLE && net_drained);
    end
  end

endmodule
