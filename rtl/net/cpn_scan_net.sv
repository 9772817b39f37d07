// Scan network

module cpn_scan_net
  import cpn_pkg::*;
#(
    parameter cpn_cfg_t CFG = CPN_CFG_DEFAULT
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              pkt_valid,
    output logic                              pkt_ready,
    input  cpn_pkt_beat_t                     pkt,
    input  logic                              abort_pattern,
    output logic                              net_partial,
    output logic                              net_any_active,
    output logic                              net_drained,
    output logic                              net_lbist_run,
    output logic                              lbist_refuse,
    output logic                              config_refuse,
    input  logic                              sticky_clear,
    output logic           [   MAX_NODES-1:0] sticky_fail,
    output logic           [   MAX_NODES-1:0] wrapper_error,
    input  cpn_dest_e                         log_route,
    output logic                              log_valid,
    input  logic                              log_ready,
    output cpn_resp_beat_t                    log,
    input  logic                              lbist_read_valid,
    output logic                              lbist_read_ready,
    input  cpn_dest_e                         lbist_read_dest,
    output logic           [MAX_CHANNELS-1:0] scan_in         [CFG.num_nodes],
    output logic                              scan_shift      [CFG.num_nodes],
    output logic                              scan_capture    [CFG.num_nodes],
    output logic           [MAX_CHANNELS-1:0] scan_ce         [CFG.num_nodes],
    input  logic           [MAX_CHANNELS-1:0] scan_out        [CFG.num_nodes],
    output logic                              wsi             [CFG.num_nodes],
    input  logic                              wso             [CFG.num_nodes],
    output logic                              select_wir      [CFG.num_nodes],
    output logic                              shift_wr        [CFG.num_nodes],
    output logic                              capture_wr      [CFG.num_nodes],
    output logic                              update_wr       [CFG.num_nodes]
);

  localparam int unsigned N = CFG.num_nodes;

  cpn_net_bus_t                       chain              [N+1];
  cpn_node_cfg_t                      node_cfg           [  N];
  logic                               cfg_disagree       [  N];
  cpn_log_req_t                       log_req            [  N];
  logic          [   WORD_W-1:0]      log_word           [  N];
  logic          [          1:0][4:0] log_count          [  N];
  logic          [PATTERN_W-1:0]      logs_done;
  logic                               clear_q;
  logic          [        N-1:0]      host_fail;
  logic          [        N-1:0]      host_wrapper_error;
  logic                               host_busy          [  N];
  logic                               busy_any;
  logic                               lbist_reading;
  logic                               lbist_done_valid;
  logic                               lbist_done_ready;
  logic          [MAX_NODES-1:0]      lbist_done_map;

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
      .bus_out       (chain[0]),
      .net_partial   (net_partial),
      .net_any_active(net_any_active),
      .net_drained   (net_drained),
      .busy_any      (busy_any),
      .lbist_reading (lbist_reading),
      .net_lbist_run (net_lbist_run),
      .lbist_refuse  (lbist_refuse),
      .config_refuse (config_refuse),
      .done_valid    (lbist_done_valid),
      .done_ready    (lbist_done_ready),
      .done_map      (lbist_done_map)
  );

  cpn_busy_tree #(
      .HOSTS(N)
  ) u_busy_tree (
      .clk     (clk),
      .rst_n   (rst_n),
      .busy    (host_busy),
      .busy_any(busy_any)
  );

  // Register the sticky-fail clear before it fans out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) clear_q <= 1'b0;
    else clear_q <= sticky_clear;
  end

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
        .sticky_clear (clear_q),
        .sticky_fail  (host_fail[k]),
        .scan_in      (scan_in[k]),
        .scan_shift   (scan_shift[k]),
        .scan_capture (scan_capture[k]),
        .scan_ce      (scan_ce[k]),
        .scan_out     (scan_out[k]),
        .wsi          (wsi[k]),
        .wso          (wso[k]),
        .select_wir   (select_wir[k]),
        .shift_wr     (shift_wr[k]),
        .capture_wr   (capture_wr[k]),
        .update_wr    (update_wr[k]),
        .wrapper_error(host_wrapper_error[k]),
        .log_req      (log_req[k]),
        .log_word     (log_word[k]),
        .log_count    (log_count[k]),
        .lbist_busy   (host_busy[k])
    );
  end

  assign sticky_fail   = MAX_NODES'(host_fail);
  assign wrapper_error = MAX_NODES'(host_wrapper_error);

  cpn_resp_merger #(
      .CFG(CFG)
  ) u_merger (
      .clk             (clk),
      .rst_n           (rst_n),
      .tail_bus        (chain[N]),
      .host_count      (log_count),
      .log_route       (log_route),
      .log_req         (log_req),
      .log_word        (log_word),
      .logs_done       (logs_done),
      .log_valid       (log_valid),
      .log_ready       (log_ready),
      .log             (log),
      .lbist_done_valid(lbist_done_valid),
      .lbist_done_ready(lbist_done_ready),
      .lbist_done_map  (lbist_done_map),
      .lbist_read_valid(lbist_read_valid),
      .lbist_read_ready(lbist_read_ready),
      .lbist_read_dest (lbist_read_dest),
      .lbist_reading   (lbist_reading)
  );

  // The linter counts the reset in disable iff as a synchronous use
  // verilator lint_off SYNCASYNCNET
  for (genvar k = 0; k < N; k++) begin : g_voted
    assert property (@(posedge clk) disable iff (!rst_n) cfg_disagree[k] |=> !cfg_disagree[k])
    else $error("cpn_scan_net: node %0d configuration copies disagree for two cycles", k);
  end

  assert property (@(posedge clk) disable iff (!rst_n) log_valid && !log_ready |=> log_valid)
  else $error("cpn_scan_net: FAIL_LOG valid dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) pkt_valid && !pkt_ready |=> pkt_valid)
  else $error("cpn_scan_net: packet valid dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) lbist_read_valid |-> !net_lbist_run)
  else $error("cpn_scan_net: LBIST result read during a run");
  assert property (@(posedge clk) disable iff (!rst_n) lbist_read_valid && !lbist_read_ready
      |=> lbist_read_valid)
  else $error("cpn_scan_net: LBIST result read dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      net_lbist_run
  ) |-> $past(
      lbist_done_valid && lbist_done_ready
  ))
  else $error("cpn_scan_net: run ended before the merger took its result");
  // verilator lint_on SYNCASYNCNET

endmodule
