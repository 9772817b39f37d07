// Wrapper serial port of one node and its scan host

`include "scan_bus_stimulus.svh"

module scan_wsp_host
  import cpn_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input cpn_net_bus_t                    bus_in,
    input logic                            sticky_clear,
    input cpn_log_req_t                    log_req,
    input logic         [MAX_CHANNELS-1:0] scan_out,
    input logic                            wso
);

  // Host 0 of three, so a test instruction delays its window by two cycles
  localparam cpn_cfg_t CFG = scan_net_cfg(3);
  localparam int unsigned INDEX = 0;
  localparam int unsigned DELAY = CFG.num_nodes - 1 - INDEX;
  localparam int unsigned HISTORY = DELAY + 3;

  cpn_net_bus_t                               bus_out;
  cpn_node_cfg_t                              cfg;
  logic                                       cfg_disagree;
  logic                                       sticky_fail;
  logic            [   MAX_CHANNELS-1:0]      scan_in;
  logic                                       scan_shift;
  logic                                       scan_capture;
  logic            [   MAX_CHANNELS-1:0]      scan_ce;
  logic            [         WORD_W-1:0]      log_word;
  logic            [                1:0][4:0] log_count;
  logic                                       lbist_busy;
  logic                                       wsi;
  logic                                       select_wir;
  logic                                       shift_wr;
  logic                                       capture_wr;
  logic                                       update_wr;
  logic                                       wrapper_error;

  logic                                       started;
  logic                                       quiet;
  cpn_net_marker_t                            marker_in;
  cpn_net_marker_t                            marker_out;

  // Expected strobes, from the marker and the instruction as the host sees them
  logic                                       capture_marker;
  logic            [        HISTORY-1:0]      functional_seen;
  logic            [        HISTORY-1:0]      test_seen;
  logic            [                4:0]      window;
  logic                                       window_start;
  logic            [                4:0]      window_left;
  logic                                       in_window;
  logic            [          WIR_W-1:0]      loaded;
  logic                                       load_start;
  logic            [WIR_LOAD_CYCLES-1:0]      load_seen;
  logic                                       load_busy;
  logic                                       expect_update;
  logic                                       expect_capture;

  // Cover bookkeeping
  logic                                       serial_shifted;
  logic                                       test_window_seen;
  logic                                       error_seen;
  logic                                       busy_q;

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
      .wsi          (wsi),
      .wso          (wso),
      .select_wir   (select_wir),
      .shift_wr     (shift_wr),
      .capture_wr   (capture_wr),
      .update_wr    (update_wr),
      .wrapper_error(wrapper_error),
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

  // The root's gaps, with those of the core wrappers
  assign marker_in = cpn_net_marker_t'(bus_in.payload[$bits(cpn_net_marker_t)-1:0]);

  scan_wsp_gap #(
      .NODES(CFG.num_nodes)
  ) u_gap (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (bus_in),
      .cfg  (cfg),
      .quiet(quiet)
  );

  // The root refuses CONFIG during a run and an LBIST for a serial host, and
  // sends no capture marker while a run is in progress
  always_comb begin
    if (rst_n) begin
      if (quiet) assume (bus_in.kind == NET_IDLE);
      if (lbist_busy) assume (bus_in.kind != NET_CONFIG);
      if (lbist_busy && bus_in.kind == NET_MARKER) assume (marker_in.pattern_abort);
      if (bus_in.kind == NET_LBIST) assume (!cpn_wir_serial(cfg.instruction));
    end
  end

  // Follow the window of every capture marker the host takes
  assign marker_out = cpn_net_marker_t'(bus_out.payload[$bits(cpn_net_marker_t)-1:0]);
  assign capture_marker = (bus_out.kind == NET_MARKER) && !marker_out.pattern_abort && cfg.active &&
      !u_host.run_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      functional_seen <= '0;
      test_seen <= '0;
    end else begin
      functional_seen <= {
        functional_seen[HISTORY-2:0], capture_marker && !cpn_wir_test(cfg.instruction)
      };
      test_seen <= {test_seen[HISTORY-2:0], capture_marker && cpn_wir_test(cfg.instruction)};
    end
  end

  assign window = 5'(cfg.capture_minus1) + 5'd1;
  assign window_start = functional_seen[0] || test_seen[DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) window_left <= '0;
    else if (window_start) window_left <= window;
    else if (window_left != '0) window_left <= window_left - 5'd1;
  end

  // Cycles of the window at the host's ports, one after window_start
  logic window_start_q;
  logic window_test_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_start_q <= 1'b0;
      window_test_q  <= 1'b0;
    end else begin
      window_start_q <= window_start;
      if (window_start) window_test_q <= test_seen[DELAY];
    end
  end

  // Follow the WIR loads: six cycles from two after the instruction changes
  assign load_start = (cfg.instruction != loaded) && !load_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded <= WS_BYPASS;
      load_seen <= '0;
    end else begin
      if (load_start) loaded <= cfg.instruction;
      load_seen <= {load_seen[WIR_LOAD_CYCLES-2:0], load_start};
    end
  end

  assign load_busy = (load_seen != '0);

  logic load_capture_due;
  logic load_update_due;
  logic load_select_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_capture_due <= 1'b0;
      load_update_due  <= 1'b0;
      load_select_due  <= 1'b0;
    end else begin
      load_capture_due <= load_seen[0];
      load_update_due  <= load_seen[WIR_LOAD_CYCLES-1];
      load_select_due  <= (load_seen != '0);
    end
  end

  assign in_window = (window_left != '0);
  assign expect_update = load_update_due || (window_start_q && window_test_q);
  assign expect_capture = load_capture_due || (test_seen[DELAY+2] && window >= 5'd2);

  // Never shift_wr inside a capture window, update_wr and capture_wr exactly
  // in their cycles, select_wir exactly in a load, and the core's capture
  // only after the update
  always_comb begin
    if (rst_n) begin
      assert (!(shift_wr && (in_window || scan_capture)));
      assert (!(scan_shift && (capture_wr || update_wr)));
      assert (update_wr == expect_update);
      assert (capture_wr == expect_capture);
      assert (select_wir == load_select_due);
      if (window_start_q && window_test_q) assert (!scan_capture && scan_ce == '0);
      if (!lbist_busy && !busy_q)
        assert (scan_capture == (in_window && !(window_start_q && window_test_q)));
      assert (!(shift_wr && capture_wr) && !(shift_wr && update_wr) && !(capture_wr && update_wr));
    end
  end

  // Record what the run reached, for the cover task, and the busy flag of
  // the cycle before, which a run's last registered capture follows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serial_shifted <= 1'b0;
      test_window_seen <= 1'b0;
      error_seen <= 1'b0;
      busy_q <= 1'b0;
    end else begin
      busy_q <= lbist_busy;
      if (shift_wr && !select_wir) serial_shifted <= 1'b1;
      if (update_wr && !select_wir) test_window_seen <= 1'b1;
      if (wrapper_error) error_seen <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (update_wr && select_wir);
      cover (capture_wr && !select_wir && window >= 5'd4);
      cover (serial_shifted && update_wr && !select_wir);
      cover (test_window_seen && serial_shifted && shift_wr && !select_wir);
      cover (wrapper_error && !cfg.active);
      cover (error_seen && !wrapper_error);
      cover (test_window_seen && scan_shift);
    end
  end

endmodule
