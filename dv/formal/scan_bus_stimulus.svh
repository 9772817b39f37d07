// Bus stimulus of the scan network proofs

`ifndef SCAN_BUS_STIMULUS_SVH
`define SCAN_BUS_STIMULUS_SVH

// Small network on an 8-bit bus, two channels, one log entry
function automatic cpn_pkg::cpn_cfg_t scan_net_cfg(input int unsigned nodes);
  cpn_pkg::cpn_cfg_t cfg;
  cfg = cpn_pkg::CPN_CFG_DEFAULT;
  cfg.build = cpn_pkg::BUILD_GROUND;
  cfg.num_nodes = nodes;
  cfg.bus_width = 8;
  cfg.channels = 2;
  cfg.log_depth = 1;
  return cfg;
endfunction

// Reset in the first cycle, and with ONCE never again
module scan_reset #(
    parameter bit ONCE = 1'b1
) (
    input  logic clk,
    input  logic rst_n,
    output logic started
);

  logic past_first = 1'b0;

  always_ff @(posedge clk) past_first <= 1'b1;

  assign started = past_first;

  always_comb begin
    if (!past_first) assume (!rst_n);
    else if (ONCE) assume (rst_n);
  end

endmodule

// Root of the network without its merger. With logs_behind low the merger
// has read every pattern, and with it high it is two patterns behind, which
// holds the root at its next pattern. No logic BIST run is taken.
module scan_bus_root
  import cpn_pkg::*;
#(
    parameter cpn_cfg_t CFG = CPN_CFG_DEFAULT
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          pkt_valid,
    output logic          pkt_ready,
    input  cpn_pkt_beat_t pkt,
    input  logic          abort_pattern,
    input  logic          logs_behind,
    output cpn_net_bus_t  bus,
    output logic          net_partial,
    output logic          net_any_active,
    output logic          net_drained
);

  logic [PATTERN_W-1:0] logs_done;
  logic                 net_lbist_run;
  logic                 lbist_refuse;
  logic                 done_valid;
  logic [MAX_NODES-1:0] done_map;

  assign logs_done = logs_behind ? u_root.pattern - PATTERN_W'(2) : u_root.pattern;

  cpn_net_root #(
      .CFG(CFG)
  ) u_root (
      .clk           (clk),
      .rst_n         (rst_n),
      .pkt_valid     (pkt_valid),
      .pkt_ready     (pkt_ready),
      .pkt           (pkt),
      .abort_pattern (abort_pattern),
      .logs_done     (logs_done),
      .bus_out       (bus),
      .net_partial   (net_partial),
      .net_any_active(net_any_active),
      .net_drained   (net_drained),
      .busy_any      (1'b0),
      .lbist_reading (1'b0),
      .net_lbist_run (net_lbist_run),
      .lbist_refuse  (lbist_refuse),
      .done_valid    (done_valid),
      .done_ready    (1'b1),
      .done_map      (done_map)
  );

endmodule

// One CONFIG of CONFIG_WORDS words, then STREAM packets of any length. A word
// is offered in every cycle, so the network runs at full rate, but a STREAM
// starts only once a node is active, as the dispatcher does. A refused word
// is offered again, with its data when HOLD_DATA is set.
module scan_config_stream
  import cpn_pkg::*;
#(
    parameter int unsigned CONFIG_WORDS = 5,
    parameter bit HOLD_DATA = 1'b0,
    localparam int unsigned CONFIG_W = $clog2(CONFIG_WORDS)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                pkt_ready,
    input  logic                net_any_active,
    input  logic [  WORD_W-1:0] config_data,
    input  logic                stream_eop,
    input  logic [  WORD_W-1:0] stream_data,
    output logic                pkt_valid,
    output cpn_pkt_beat_t       pkt,
    output logic                config_sent,
    output logic [CONFIG_W-1:0] config_word
);

  logic              in_packet;
  logic              stalled;
  logic              held_eop;
  logic [WORD_W-1:0] held_word;

  // Frame the packets
  always_comb begin
    pkt = '0;
    pkt.desc.ptype = config_sent ? PKT_STREAM : PKT_CONFIG;
    pkt.desc.length = config_sent ? LEN_W'(1) : LEN_W'(CONFIG_WORDS);
    pkt.sop = !in_packet;
    if (config_sent) begin
      pkt.eop  = stalled ? held_eop : stream_eop;
      pkt.data = (HOLD_DATA && stalled) ? held_word : stream_data;
    end else begin
      pkt.eop  = (config_word == CONFIG_W'(CONFIG_WORDS - 1));
      pkt.data = config_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_sent <= 1'b0;
      config_word <= '0;
      in_packet <= 1'b0;
      stalled <= 1'b0;
      held_eop <= 1'b0;
    end else begin
      stalled  <= pkt_valid && !pkt_ready;
      held_eop <= pkt.eop;
      if (pkt_valid && pkt_ready) begin
        in_packet <= !pkt.eop;
        if (!config_sent) begin
          config_word <= config_word + CONFIG_W'(1);
          if (pkt.eop) config_sent <= 1'b1;
        end
      end
    end
  end

  // Keep the refused word
  if (HOLD_DATA) begin : g_hold
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) held_word <= '0;
      else held_word <= pkt.data;
    end
  end else begin : g_no_hold
    assign held_word = '0;
  end

  assign pkt_valid = !config_sent || in_packet || net_any_active;

endmodule

// Quiet time of the bus at one node: nothing may follow a capture marker
// for C + K cycles, C being the node's window under the configuration in
// force, nor an abort marker, or any marker of an inactive node, for K
module scan_marker_gap
  import cpn_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  cpn_net_bus_t  bus,
    input  cpn_node_cfg_t cfg,
    output logic          quiet,
    output logic [   4:0] gap_left
);

  cpn_net_marker_t marker;

  assign marker = cpn_net_marker_t'(bus.payload[$bits(cpn_net_marker_t)-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_left <= '0;
    end else if (bus.kind == NET_MARKER) begin
      if (marker.pattern_abort || !cfg.active) gap_left <= 5'(CAPTURE_MARGIN);
      else gap_left <= 5'(cfg.capture_minus1) + 5'd1 + 5'(CAPTURE_MARGIN);
    end else if (gap_left != '0) begin
      gap_left <= gap_left - 5'd1;
    end
  end

  assign quiet = (gap_left != '0);

endmodule

// Quiet time of the bus at one node with core wrappers: after a capture
// marker C + K cycles, and N - 1 more under a test instruction; after an
// abort marker, or any marker of an inactive node, K; and after an end
// marker that changes the node's instruction, WIR_GAP cycles from the one
// in which the new instruction takes effect
module scan_wsp_gap
  import cpn_pkg::*;
#(
    parameter int unsigned NODES = 1
) (
    input  logic          clk,
    input  logic          rst_n,
    input  cpn_net_bus_t  bus,
    input  cpn_node_cfg_t cfg,
    output logic          quiet
);

  cpn_net_marker_t             marker;
  logic            [      5:0] gap_left;
  logic            [WIR_W-1:0] instruction_q;
  logic                        instruction_changed;
  logic            [      3:0] wir_gap_left;

  assign marker = cpn_net_marker_t'(bus.payload[$bits(cpn_net_marker_t)-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_left <= '0;
    end else if (bus.kind == NET_MARKER) begin
      if (marker.pattern_abort || !cfg.active) gap_left <= 6'(CAPTURE_MARGIN);
      else if (cpn_wir_test(cfg.instruction))
        gap_left <= 6'(cfg.capture_minus1) + 6'd1 + 6'(CAPTURE_MARGIN) + 6'(NODES - 1);
      else gap_left <= 6'(cfg.capture_minus1) + 6'd1 + 6'(CAPTURE_MARGIN);
    end else if (gap_left != '0) begin
      gap_left <= gap_left - 6'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) instruction_q <= WS_BYPASS;
    else instruction_q <= cfg.instruction;
  end

  assign instruction_changed = (cfg.instruction != instruction_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wir_gap_left <= '0;
    else if (instruction_changed) wir_gap_left <= 4'(WIR_GAP - 1);
    else if (wir_gap_left != '0) wir_gap_left <= wir_gap_left - 4'd1;
  end

  assign quiet = (gap_left != '0) || instruction_changed || (wir_gap_left != '0);

endmodule

`endif
