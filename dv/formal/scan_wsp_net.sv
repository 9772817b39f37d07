// Wrapper serial ports of two hosts behind the root

`include "scan_bus_stimulus.svh"

module scan_wsp_net
  import cpn_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              pkt_eop,
    input logic [WORD_W-1:0] stream_data,
    input logic [ WIR_W-1:0] instruction_0,
    input logic [ WIR_W-1:0] instruction_1,
    input logic [       1:0] capture_0,
    input logic [       1:0] capture_1,
    input logic              wso_0,
    input logic              wso_1
);

  // Two nodes, one channel each, P of one frame of B bits
  localparam cpn_cfg_t CFG = scan_net_cfg(2);
  localparam int unsigned N = 2;
  localparam int unsigned CONFIG_WORDS = 8;

  logic                                  pkt_valid;
  logic                                  pkt_ready;
  cpn_pkt_beat_t                         pkt;
  logic                                  net_partial;
  logic                                  net_any_active;
  logic                                  net_drained;
  cpn_net_bus_t                          chain            [N+1];
  cpn_node_cfg_t                         node_cfg         [  N];
  logic                                  cfg_disagree     [  N];
  logic                                  lbist_busy       [  N];
  logic                                  sticky_fail      [  N];
  logic          [      WORD_W-1:0]      log_word         [  N];
  logic          [             1:0][4:0] log_count        [  N];
  logic          [MAX_CHANNELS-1:0]      scan_in          [  N];
  logic                                  scan_shift       [  N];
  logic                                  scan_capture     [  N];
  logic          [MAX_CHANNELS-1:0]      scan_ce          [  N];
  logic                                  wso              [  N];
  logic                                  wsi              [  N];
  logic                                  select_wir       [  N];
  logic                                  shift_wr         [  N];
  logic                                  capture_wr       [  N];
  logic                                  update_wr        [  N];
  logic                                  wrapper_error    [  N];

  logic                                  started;
  logic          [            11:0]      choice;
  logic          [            11:0]      choice_q;
  logic                                  config_sent;
  logic          [             2:0]      config_word;
  logic          [      WORD_W-1:0]      config_data;
  logic          [           N-1:0]      test_update;
  logic          [           N-1:0]      window_update;
  logic                                  aligned;
  logic                                  test_window_done;

  assign wso[0] = wso_0;
  assign wso[1] = wso_1;

  // Root, nodes and hosts; the merger is taken to finish every pattern at once
  scan_bus_root #(
      .CFG(CFG)
  ) u_bus_root (
      .clk           (clk),
      .rst_n         (rst_n),
      .pkt_valid     (pkt_valid),
      .pkt_ready     (pkt_ready),
      .pkt           (pkt),
      .abort_pattern (1'b0),
      .logs_behind   (1'b0),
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

    cpn_scan_host #(
        .CFG  (CFG),
        .INDEX(k)
    ) u_host (
        .clk          (clk),
        .rst_n        (rst_n),
        .bus          (chain[k+1]),
        .cfg          (node_cfg[k]),
        .sticky_clear (1'b0),
        .sticky_fail  (sticky_fail[k]),
        .scan_in      (scan_in[k]),
        .scan_shift   (scan_shift[k]),
        .scan_capture (scan_capture[k]),
        .scan_ce      (scan_ce[k]),
        .scan_out     ('0),
        .wsi          (wsi[k]),
        .wso          (wso[k]),
        .select_wir   (select_wir[k]),
        .shift_wr     (shift_wr[k]),
        .capture_wr   (capture_wr[k]),
        .update_wr    (update_wr[k]),
        .wrapper_error(wrapper_error[k]),
        .log_req      ('0),
        .log_word     (log_word[k]),
        .log_count    (log_count[k]),
        .lbist_busy   (lbist_busy[k])
    );
  end

  // Reset once, at the start
  scan_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started)
  );

  // Hold the solver's choice of instructions and windows for the run
  assign choice = {instruction_0, instruction_1, capture_0, capture_1};

  always_ff @(posedge clk) choice_q <= choice;

  always_comb begin
    if (started) assume (choice == choice_q);
  end

  // Send one CONFIG naming both nodes, each with one channel at its own bit
  // of a frame of B bits, then STREAM packets of any data
  always_comb begin
    case (config_word)
      3'd0: config_data = {1'b1, 31'd0};
      3'd1: config_data = 32'(CFG.bus_width);
      3'd2: config_data = {3'd0, 13'd0, 1'b0, 5'd0, 1'b0, 1'b1, 2'd0, 6'd0};
      3'd3: config_data = {4'd0, instruction_0, 4'd0, 2'd0, capture_0, 16'd0};
      3'd4: config_data = 32'h1;
      3'd5: config_data = {3'd0, 13'd1, 1'b0, 5'd0, 1'b0, 1'b1, 2'd0, 6'd1};
      3'd6: config_data = {4'd0, instruction_1, 4'd0, 2'd0, capture_1, 16'd0};
      default: config_data = 32'h1;
    endcase
  end

  scan_config_stream #(
      .CONFIG_WORDS(CONFIG_WORDS)
  ) u_source (
      .clk           (clk),
      .rst_n         (rst_n),
      .pkt_ready     (pkt_ready),
      .net_any_active(net_any_active),
      .config_data   (config_data),
      .stream_eop    (pkt_eop),
      .stream_data   (stream_data),
      .pkt_valid     (pkt_valid),
      .pkt           (pkt),
      .config_sent   (config_sent),
      .config_word   (config_word)
  );

  // Hosts under a test instruction update in the same cycle
  for (genvar k = 0; k < N; k++) begin : g_update
    assign test_update[k]   = node_cfg[k].active && cpn_wir_test(node_cfg[k].instruction);
    assign window_update[k] = update_wr[k] && !select_wir[k];
  end

  assign aligned = (window_update & test_update) == '0 || (window_update == test_update);

  for (genvar k = 0; k < N; k++) begin : g_host
    always_comb begin
      if (rst_n) begin
        // No bus word of any kind reaches a host during its WIR load
        if (g_node[k].u_host.wir_loading || select_wir[k]) assert (chain[k+1].kind == NET_IDLE);

        // Nothing but idle cycles reach a host while its window is due or open
        if (g_node[k].u_host.window_wait != '0 || g_node[k].u_host.capture_left != '0)
          assert (chain[k+1].kind == NET_IDLE);

        assert (!(shift_wr[k] && scan_capture[k]) && !(scan_shift[k] && scan_capture[k]));
      end
    end
  end

  always_comb begin
    if (rst_n) assert (aligned);
  end

  // Record a window under a test instruction, for the cover of the next word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) test_window_done <= 1'b0;
    else if (window_update[N-1]) test_window_done <= 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      cover (window_update == 2'b11);
      cover (window_update[0] && cpn_wir_serial(
          node_cfg[0].instruction
      ) && !cpn_wir_serial(
          node_cfg[1].instruction
      ));
      cover (update_wr[1] && select_wir[1] && wrapper_error[0]);
      cover (shift_wr[1] && !select_wir[1] && node_cfg[0].active && !cpn_wir_serial(
          node_cfg[0].instruction
      ));
      cover (test_window_done && chain[N].kind == NET_DATA);
    end
  end

endmodule
