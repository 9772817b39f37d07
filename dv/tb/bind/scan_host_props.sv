// Shift and capture of a scan host

module cpn_scan_host_props
  import cpn_pkg::*;
#(
    parameter int unsigned CHANNELS = 1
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
    input logic                             select_wir,
    input logic                             shift_wr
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

  scan_capture_after_shift :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(scan_capture) && shifts != '0);

endmodule

bind cpn_scan_host cpn_scan_host_props #(.CHANNELS(CFG.channels)) u_scan_host_props (.*);
