// Shift and capture of one node and its scan host

`include "scan_bus_stimulus.svh"

module scan_capture_host
  import cpn_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input cpn_net_bus_t                    bus_in,
    input logic                            sticky_clear,
    input cpn_log_req_t                    log_req,
    input logic         [MAX_CHANNELS-1:0] scan_out
);

  // Host 1 of two
  localparam cpn_cfg_t CFG = scan_net_cfg(2);
  localparam int unsigned INDEX = 1;

  cpn_net_bus_t                            bus_out;
  cpn_node_cfg_t                           cfg;
  logic                                    cfg_disagree;
  logic                                    sticky_fail;
  logic            [MAX_CHANNELS-1:0]      scan_in;
  logic                                    scan_shift;
  logic                                    scan_capture;
  logic            [MAX_CHANNELS-1:0]      scan_ce;
  logic            [      WORD_W-1:0]      log_word;
  logic            [             1:0][4:0] log_count;
  logic                                    lbist_busy;

  logic                                    started;
  logic                                    quiet;
  logic            [             4:0]      gap_left;
  cpn_net_marker_t                         marker;
  logic                                    shifted;
  logic                                    captured;
  logic                                    capture_q;
  logic                                    aborted;
  logic                                    long_window;
  logic            [             3:0]      since_window;
  logic                                    ever_captured = 1'b0;
  logic                                    reset_seen = 1'b0;
  logic                                    run_captured;
  logic                                    run_ended;
  logic                                    run_cut;
  logic                                    busy_q;
  logic                                    compressed_shift;
  logic                                    warmed;
  logic                                    short_pattern;
  logic                                    short_open;
  logic                                    short_shift;

  cpn_node #(
      .INDEX(INDEX)
  ) u_node (
      .clk         (clk),
      .rst_n       (rst_n),
      .bus_in      (bus_in),
      .bus_out     (bus_out),
      .cfg         (cfg),
      .cfg_disagree(cfg_disagree)
  );

  cpn_scan_host #(
      .CFG  (CFG),
      .INDEX(INDEX)
  ) u_host (
      .clk          (clk),
      .rst_n        (rst_n),
      .bus          (bus_out),
      .cfg          (cfg),
      .sticky_clear (sticky_clear),
      .sticky_fail  (sticky_fail),
      .scan_in      (scan_in),
      .scan_shift   (scan_shift),
      .scan_capture (scan_capture),
      .scan_ce      (scan_ce),
      .scan_out     (scan_out),
      .wsi          (),
      .wso          (1'b0),
      .select_wir   (),
      .shift_wr     (),
      .capture_wr   (),
      .update_wr    (),
      .wrapper_error(),
      .log_req      (log_req),
      .log_word     (log_word),
      .log_count    (log_count),
      .lbist_busy   (lbist_busy)
  );

  // Start in reset; rst_n may fall again at any cycle
  scan_reset #(
      .ONCE(1'b0)
  ) u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started)
  );

  // The root sends nothing for C + K cycles after a capture marker, where C is
  // this node's window under the configuration in force, and for K after an
  // abort marker. Its real gap, max C + K over the active hosts, is no shorter.
  // Logic BIST words, data words and markers may come in any other cycle, also
  // while a run is going on.
  assign marker = cpn_net_marker_t'(bus_in.payload[$bits(cpn_net_marker_t)-1:0]);

  scan_marker_gap u_gap (
      .clk     (clk),
      .rst_n   (rst_n),
      .bus     (bus_in),
      .cfg     (cfg),
      .quiet   (quiet),
      .gap_left(gap_left)
  );

  always_comb begin
    if (rst_n && quiet) assume (bus_in.kind == NET_IDLE);
  end

  // Never shift while the capture window is open
  always_comb begin
    if (rst_n) assert (!(scan_shift && scan_capture));
  end

  // Mark compressed shifts, warm-up frames since the last window, and a
  // pattern whose first frame is already a used frame (I + L > P)
  assign short_pattern = u_host.is_data && u_host.word.first && cfg.compressed &&
      !u_host.use_base[SHIFT_W+1] && u_host.use_base != '0;

  // Record what the run reached, for the cover task
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compressed_shift <= 1'b0;
      warmed <= 1'b0;
      short_open <= 1'b0;
      short_shift <= 1'b0;
      shifted <= 1'b0;
      captured <= 1'b0;
      capture_q <= 1'b0;
      aborted <= 1'b0;
      long_window <= 1'b0;
      since_window <= '1;
      run_captured <= 1'b0;
      run_ended <= 1'b0;
      run_cut <= 1'b0;
      busy_q <= 1'b0;
    end else begin
      compressed_shift <= u_host.a_shift && u_host.a_compressed;
      if (scan_capture) warmed <= 1'b0;
      else if (u_host.a_warmup) warmed <= 1'b1;
      if (short_pattern) short_open <= 1'b1;
      else if (scan_capture) short_open <= 1'b0;
      if (short_open && scan_shift) short_shift <= 1'b1;
      else if (scan_capture) short_shift <= 1'b0;
      busy_q <= lbist_busy;
      if (lbist_busy && scan_capture) run_captured <= 1'b1;
      if (busy_q && !lbist_busy && run_captured) run_ended <= 1'b1;
      if (bus_in.kind == NET_MARKER && marker.pattern_abort && lbist_busy && scan_capture)
        run_cut <= 1'b1;
      if (scan_capture) since_window <= '0;
      else if (since_window != '1) since_window <= since_window + 4'd1;
      capture_q <= scan_capture;
      if (scan_shift) shifted <= 1'b1;
      if (scan_capture) captured <= 1'b1;
      if (bus_in.kind == NET_MARKER && marker.pattern_abort && shifted) aborted <= 1'b1;
      if (scan_capture && cfg.capture_minus1 == 4'd15) long_window <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_capture) ever_captured <= 1'b1;
    if (started && !rst_n && ever_captured) reset_seen <= 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      cover (shifted && scan_capture && !capture_q);
      cover (captured && scan_shift);
      cover (since_window <= 4'd6 && scan_shift);
      cover (aborted && scan_shift);
      cover (long_window && !scan_capture && scan_shift);
      cover (reset_seen && shifted && scan_capture);
      cover (run_captured && lbist_busy && scan_shift);
      cover (run_ended && !lbist_busy && scan_shift);
      cover (run_ended && !lbist_busy && scan_capture);
      cover (run_cut && !lbist_busy);
      for (int d = 0; d < 4; d++) begin
        cover (scan_shift && compressed_shift && warmed && cfg.inputs_log2 == 2'(d) &&
               since_window <= 4'd6);
      end
      cover (short_shift && scan_capture && !capture_q && cfg.compressed);
      cover (warmed && captured && scan_capture && !capture_q);
      cover (lbist_busy && scan_shift && cfg.compressed);
    end
  end

endmodule
