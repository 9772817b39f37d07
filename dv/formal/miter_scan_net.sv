// Scan network against its mutant

module miter_scan_net
  import cpn_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             pkt_valid,
    input cpn_pkt_beat_t                    pkt,
    input logic                             abort_pattern,
    input logic                             sticky_clear,
    input cpn_dest_e                        log_route,
    input logic                             log_ready,
    input logic          [MAX_CHANNELS-1:0] scan_out
);

  // Smallest network: one node of one channel, one log entry
  localparam cpn_cfg_t CFG = '{
      build: BUILD_GROUND,
      num_nodes: 1,
      bus_width: 32,
      channels: 1,
      log_depth: 1,
      num_macros: CPN_CFG_DEFAULT.num_macros,
      geom: CPN_CFG_DEFAULT.geom,
      macro_type: CPN_CFG_DEFAULT.macro_type,
      idcode: CPN_CFG_DEFAULT.idcode
  };

  typedef struct packed {
    logic                    pkt_ready;
    logic                    net_partial;
    logic                    net_any_active;
    logic                    net_drained;
    logic [MAX_NODES-1:0]    sticky_fail;
    logic                    log_valid;
    cpn_resp_beat_t          log;
    logic [MAX_CHANNELS-1:0] scan_in;
    logic                    scan_shift;
    logic                    scan_capture;
    logic [MAX_CHANNELS-1:0] scan_ce;
  } outputs_t;

  outputs_t                    gold;
  outputs_t                    mutant;
  logic     [MAX_CHANNELS-1:0] scan_out_node  [1];
  logic     [MAX_CHANNELS-1:0] gold_scan_in   [1];
  logic                        gold_scan_shift[1];
  logic                        gold_capture   [1];
  logic     [MAX_CHANNELS-1:0] gold_scan_ce   [1];
  logic     [MAX_CHANNELS-1:0] mutant_scan_in [1];
  logic                        mutant_shift   [1];
  logic                        mutant_capture [1];
  logic     [MAX_CHANNELS-1:0] mutant_scan_ce [1];
  logic                        started = 1'b0;

  assign scan_out_node[0] = scan_out;

  cpn_scan_net #(
      .CFG(CFG)
  ) u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .pkt_valid     (pkt_valid),
      .pkt_ready     (gold.pkt_ready),
      .pkt           (pkt),
      .abort_pattern (abort_pattern),
      .net_partial   (gold.net_partial),
      .net_any_active(gold.net_any_active),
      .net_drained   (gold.net_drained),
      .sticky_clear  (sticky_clear),
      .sticky_fail   (gold.sticky_fail),
      .log_route     (log_route),
      .log_valid     (gold.log_valid),
      .log_ready     (log_ready),
      .log           (gold.log),
      .scan_in       (gold_scan_in),
      .scan_shift    (gold_scan_shift),
      .scan_capture  (gold_capture),
      .scan_ce       (gold_scan_ce),
      .scan_out      (scan_out_node)
  );

  cpn_scan_net_mutant #(
      .CFG(CFG)
  ) u_mutant (
      .clk           (clk),
      .rst_n         (rst_n),
      .pkt_valid     (pkt_valid),
      .pkt_ready     (mutant.pkt_ready),
      .pkt           (pkt),
      .abort_pattern (abort_pattern),
      .net_partial   (mutant.net_partial),
      .net_any_active(mutant.net_any_active),
      .net_drained   (mutant.net_drained),
      .sticky_clear  (sticky_clear),
      .sticky_fail   (mutant.sticky_fail),
      .log_route     (log_route),
      .log_valid     (mutant.log_valid),
      .log_ready     (log_ready),
      .log           (mutant.log),
      .scan_in       (mutant_scan_in),
      .scan_shift    (mutant_shift),
      .scan_capture  (mutant_capture),
      .scan_ce       (mutant_scan_ce),
      .scan_out      (scan_out_node)
  );

  assign gold.scan_in = gold_scan_in[0];
  assign gold.scan_shift = gold_scan_shift[0];
  assign gold.scan_capture = gold_capture[0];
  assign gold.scan_ce = gold_scan_ce[0];
  assign mutant.scan_in = mutant_scan_in[0];
  assign mutant.scan_shift = mutant_shift[0];
  assign mutant.scan_capture = mutant_capture[0];
  assign mutant.scan_ce = mutant_scan_ce[0];

  // Start both from reset, then let the inputs run free
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  always_comb begin
    if (started) assert (gold == mutant);
  end

endmodule
