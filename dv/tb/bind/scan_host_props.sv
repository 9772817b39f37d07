// Shift and capture of a scan host

module cpn_scan_host_props
  import cpn_pkg::*;
#(
    parameter int unsigned CHANNELS = 1,
    parameter int unsigned DELAY = 0
) (
    input logic                             clk,
    input logic                             rst_n,
    input cpn_net_bus_t                     bus,
    input cpn_node_cfg_t                    cfg,
    input logic          [MAX_CHANNELS-1:0] scan_in,
    input logic                             scan_shift,
    input logic                             scan_capture,
    input logic          [MAX_CHANNELS-1:0] scan_ce,
    input logic                             lbist_busy,
    input logic                             run_hold,
    input logic                             select_wir,
    input logic                             shift_wr,
    input logic                             capture_wr,
    input logic                             update_wr
);

  localparam int unsigned COUNT_W = SHIFT_W + 1;

  cpn_net_marker_t                    marker;
  logic            [             5:0] width;
  logic            [MAX_CHANNELS-1:0] used;
  logic            [     COUNT_W-1:0] shifts;
  logic                               aborted;
  logic            [             4:0] window;
  logic                               capture_q;
  logic                               busy_q;
  logic                               cut;
  logic                               capture_marker;
  logic                               test_marker;
  logic                               window_due;
  logic                               functional_seen;
  logic            [       DELAY+2:0] test_seen;
  logic            [             4:0] window_left;

  // Channels a shift drives: the active ones below the configured count
  assign marker = cpn_net_marker_t'(bus.payload[$bits(cpn_net_marker_t)-1:0]);
  assign width = (6'(cfg.channels_minus1) + 6'd1 < 6'(CHANNELS)) ? 6'(cfg.channels_minus1) + 6'd1 :
      6'(CHANNELS);
  assign used = MAX_CHANNELS'((64'd1 << width) - 64'd1);

  // Count shifts since the last capture window, the start of a run or its
  // end, and the cycles of each window. An abort may cut a window of a run.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shifts <= '0;
      aborted <= 1'b0;
      window <= '0;
      capture_q <= 1'b0;
      busy_q <= 1'b0;
      cut <= 1'b0;
    end else begin
      capture_q <= scan_capture;
      busy_q <= lbist_busy;
      if (scan_capture) window <= window + 5'd1;
      else window <= '0;
      if (bus.kind == NET_MARKER && marker.pattern_abort) cut <= 1'b1;
      else if (bus.kind == NET_DATA || bus.kind == NET_LBIST) cut <= 1'b0;
      if (scan_capture) begin
        shifts  <= '0;
        aborted <= 1'b0;
      end else if (bus.kind == NET_MARKER && marker.pattern_abort) begin
        shifts  <= '0;
        aborted <= 1'b1;
      end else if (bus.kind == NET_LBIST || (busy_q && !lbist_busy)) begin
        shifts <= '0;
      end else if (scan_shift) begin
        shifts <= shifts + COUNT_W'(1);
      end
    end
  end

  scan_no_shift_in_capture :
  assert property (@(posedge clk) disable iff (!rst_n) !(scan_shift && scan_capture))
  else $error("cpn_scan_host: shift while the capture window is open");

  scan_shift_channels :
  assert property (@(posedge clk) disable iff (!rst_n) scan_shift |-> (scan_in & ~used) == '0 &&
      scan_ce == used)
  else $error("cpn_scan_host: shift drives channels outside the active ones");

  scan_shift_count :
  assert property (@(posedge clk) disable iff (!rst_n) scan_shift && !aborted |->
      shifts < COUNT_W'(cfg.length_minus1) + COUNT_W'(1))
  else $error("cpn_scan_host: more shifts in a pattern than its longest chain");

  // A shift through the WSP clears scan-in, which stays low under a serial instruction
  scan_in_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !scan_shift && !(shift_wr && !select_wir)
      |-> $stable(
      scan_in
  ))
  else $error("cpn_scan_host: scan-in changed without a shift");

  scan_in_low_serial :
  assert property (@(posedge clk) disable iff (!rst_n) shift_wr && !select_wir |-> scan_in == '0)
  else $error("cpn_scan_host: scan-in driven in a shift through the WSP");

  // Under a test instruction the update cycle comes first, so the core captures C - 1 times
  scan_capture_length :
  assert property (@(posedge clk) disable iff (!rst_n) capture_q && !scan_capture && !cut |->
      window == 5'(cfg.capture_minus1) + 5'd1 - 5'(cpn_wir_test(
      cfg.instruction
  ) && !busy_q))
  else $error("cpn_scan_host: capture window of the wrong length");

  // Follow the window of every capture marker the host takes: it opens two
  // cycles on, or DELAY cycles later under a test instruction
  assign capture_marker = bus.kind == NET_MARKER && !marker.pattern_abort && cfg.active && !run_hold;
  assign test_marker = capture_marker && cpn_wir_test(cfg.instruction);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      functional_seen <= 1'b0;
      test_seen <= '0;
    end else begin
      functional_seen <= capture_marker && !test_marker;
      test_seen <= {test_seen[DELAY+1:0], test_marker};
    end
  end

  assign window_due = functional_seen || test_seen[DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) window_left <= '0;
    else if (window_due) window_left <= 5'(cfg.capture_minus1) + 5'd1;
    else if (window_left != '0) window_left <= window_left - 5'd1;
  end

  wsp_no_shift_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) !(shift_wr && (window_left != '0 ||
      scan_capture)))
  else $error("cpn_scan_host: shift_wr inside the capture window");

  wsp_update_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) test_marker |-> ##(DELAY + 2)
      update_wr && !select_wir && !scan_capture && scan_ce == '0)
  else $error("cpn_scan_host: no update_wr alone in the first window cycle");

  wsp_capture_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) test_marker && cfg.capture_minus1 != '0 |->
      ##(DELAY + 3) capture_wr && scan_capture)
  else $error("cpn_scan_host: no capture_wr with the first capture");

  wsp_update_only :
  assert property (@(posedge clk) disable iff (!rst_n) update_wr && !select_wir |->
      test_seen[DELAY+1])
  else $error("cpn_scan_host: update_wr outside its window cycle and WIR load");

  // The configuration holds through the window, so its C applies here
  wsp_capture_only :
  assert property (@(posedge clk) disable iff (!rst_n) capture_wr && !select_wir |->
      test_seen[DELAY+2] && cfg.capture_minus1 != '0)
  else $error("cpn_scan_host: capture_wr outside its window cycle and WIR load");

  wsp_load_shape :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      select_wir
  ) |-> capture_wr ##1
      (shift_wr && select_wir) [* WIR_W] ##1 (update_wr && select_wir) ##1 !select_wir)
  else $error("cpn_scan_host: WIR load out of order");

  scan_capture_after_shift :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(scan_capture) && shifts != '0);

endmodule

bind cpn_scan_host cpn_scan_host_props #(
    .CHANNELS(CFG.channels),
    .DELAY   (CFG.num_nodes - 1 - INDEX)
) u_scan_host_props (.*);

// Windows of the hosts under a test instruction, across the network
module cpn_scan_net_wsp_props
  import cpn_pkg::*;
#(
    parameter int unsigned N = 1
) (
    input logic          clk,
    input logic          rst_n,
    input cpn_node_cfg_t node_cfg  [N],
    input logic          select_wir[N],
    input logic          update_wr [N]
);

  logic [N-1:0] test_hosts;
  logic [N-1:0] updates;

  always_comb begin
    for (int k = 0; k < N; k++) begin
      test_hosts[k] = node_cfg[k].active && cpn_wir_test(node_cfg[k].instruction);
      updates[k] = update_wr[k] && !select_wir[k];
    end
  end

  // Every active host under a test instruction updates in the same cycle
  wsp_windows_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) (updates & test_hosts) != '0 |->
      updates == test_hosts)
  else $error("cpn_scan_net: hosts under a test instruction update in different cycles");

endmodule

bind cpn_scan_net cpn_scan_net_wsp_props #(
    .N(CFG.num_nodes)
) u_scan_net_wsp_props (
    .clk       (clk),
    .rst_n     (rst_n),
    .node_cfg  (node_cfg),
    .select_wir(select_wir),
    .update_wr (update_wr)
);
