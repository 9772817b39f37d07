// Logic BIST run sequence of one scan host

module lbist_run
  import cpn_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input cpn_net_bus_t                    bus_in,
    input cpn_node_cfg_t                   cfg,
    input logic                            sticky_clear,
    input cpn_log_req_t                    log_req,
    input logic         [MAX_CHANNELS-1:0] scan_out
);

  // Host 1 of two on an 8-bit bus, two channels, one log entry
  localparam cpn_cfg_t CFG = '{
      build: BUILD_GROUND,
      num_nodes: 2,
      bus_width: 8,
      channels: 2,
      log_depth: 1,
      num_macros: CPN_CFG_DEFAULT.num_macros,
      geom: CPN_CFG_DEFAULT.geom,
      macro_type: CPN_CFG_DEFAULT.macro_type,
      idcode: CPN_CFG_DEFAULT.idcode
  };
  localparam int unsigned INDEX = 1;
  localparam logic [MAX_CHANNELS-1:0] BUILD_MASK = MAX_CHANNELS'((64'd1 << CFG.channels) - 1);

  // Sizes of the proof: chains of 1 to 4, windows of 1 to 4, 1 to 3 patterns
  localparam int unsigned MAX_LENGTH = 4;
  localparam int unsigned MAX_WINDOW = 4;
  localparam int unsigned MAX_PATTERNS = 3;

  typedef enum logic [1:0] {
    RECORD_NONE,
    RECORD_SEED,
    RECORD_ARMED
  } record_e;

  // Design under proof
  logic                                 sticky_fail;
  logic            [MAX_CHANNELS-1:0]   scan_in;
  logic                                 scan_shift;
  logic                                 scan_capture;
  logic            [MAX_CHANNELS-1:0]   scan_ce;
  logic            [      WORD_W-1:0]   log_word;
  logic            [             1:0][4:0] log_count;
  logic                                 lbist_busy;

  // Bus rules
  logic                                 started = 1'b0;
  logic            [             4:0]   gap_left;
  cpn_net_marker_t                      marker_in;
  cpn_net_lbist_t                       lbist_in;
  logic                                 command_open;
  cpn_node_cfg_t                        cfg_q;
  logic                                 live;

  // Record model, in the cycle the host sees the bus
  cpn_net_bus_t                         bus_q;
  cpn_net_lbist_t                       word_q;
  cpn_net_marker_t                      marker_q;
  logic                                 abort_q;
  logic                                 took_seed;
  logic                                 took_expect;
  logic                                 run_starts;
  record_e                              record_state;

  // Run model, in the cycle the host drives its ports
  logic                                 pending;
  logic                                 active;
  logic                                 abort_seen;
  logic            [             1:0]   patterns_total;
  logic            [             2:0]   length;
  logic            [             2:0]   window;
  logic            [MAX_CHANNELS-1:0]   used;
  logic            [MAX_CHANNELS-1:0]   capture_mask;
  logic            [             3:0]   pos;
  logic            [             1:0]   phase_count;
  logic                                 in_shift;
  logic                                 in_capture;
  logic                                 last_shift;
  logic                                 window_last;
  logic            [             3:0]   period_last;
  logic                                 active_next;
  logic            [             3:0]   pos_next;
  logic                                 quiet;
  logic                                 run_ports_ok;
  logic                                 run_quiet_ok;

  // Cover bookkeeping
  logic                                 ever_active = 1'b0;
  logic                                 reset_seen = 1'b0;
  logic            [             2:0]   since_stream;

  cpn_scan_host #(
      .CFG  (CFG),
      .INDEX(INDEX)
  ) u_host (
      .clk         (clk),
      .rst_n       (rst_n),
      .bus         (bus_q),
      .cfg         (cfg),
      .sticky_clear(sticky_clear),
      .sticky_fail (sticky_fail),
      .scan_in     (scan_in),
      .scan_shift  (scan_shift),
      .scan_capture(scan_capture),
      .scan_ce     (scan_ce),
      .scan_out     (scan_out),
      .wsi          (),
      .wso          (1'b0),
      .select_wir   (),
      .shift_wr     (),
      .capture_wr   (),
      .update_wr    (),
      .wrapper_error(),
      .log_req     (log_req),
      .log_word    (log_word),
      .log_count   (log_count),
      .lbist_busy  (lbist_busy)
  );

  // Start in reset; rst_n may fall again at any cycle
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Keep the root's gap after capture and abort markers, as scan_capture_host does
  assign marker_in = cpn_net_marker_t'(bus_in.payload[$bits(cpn_net_marker_t)-1:0]);
  assign lbist_in  = cpn_net_lbist_t'(bus_in.payload[$bits(cpn_net_lbist_t)-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_left <= '0;
    end else if (bus_in.kind == NET_MARKER) begin
      if (marker_in.pattern_abort || !cfg.active) gap_left <= 5'(CAPTURE_MARGIN);
      else gap_left <= 5'(cfg.capture_minus1) + 5'd1 + 5'(CAPTURE_MARGIN);
    end else if (gap_left != '0) begin
      gap_left <= gap_left - 5'd1;
    end
  end

  // Track an LBIST command from its first record to its start, cancel or abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_open <= 1'b0;
    end else if (bus_in.kind == NET_MARKER && marker_in.pattern_abort) begin
      command_open <= 1'b0;
    end else if (bus_in.kind == NET_LBIST) begin
      command_open <= (lbist_in.op == LBIST_SEED_MASK) || (lbist_in.op == LBIST_EXPECT);
    end
  end

  // The root sends no CONFIG during a command or run and no LBIST during a run,
  // sizes are the proof's, and N is never zero
  always_comb begin
    if (rst_n) begin
      if (gap_left != '0) assume (bus_in.kind == NET_IDLE);
      if (command_open || lbist_busy) assume (bus_in.kind != NET_CONFIG);
      if (lbist_busy && !command_open) assume (bus_in.kind != NET_LBIST);
      if (live) assume (cfg == cfg_q || bus_q.kind == NET_CONFIG);
      assume (cfg.length_minus1 < SHIFT_W'(MAX_LENGTH));
      assume (cfg.capture_minus1 < 4'(MAX_WINDOW));
      // Functional instructions only: a test instruction moves the window
      assume (!cpn_wir_test(cfg.instruction));
      if (bus_in.kind == NET_LBIST && lbist_in.op == LBIST_START) begin
        assume (lbist_in.word_lo[LBIST_PATTERNS_W-1:0] != '0);
        assume (lbist_in.word_lo[LBIST_PATTERNS_W-1:0] <= LBIST_PATTERNS_W'(MAX_PATTERNS));
      end
    end
  end

  // Stand in for the node: its bus stage, and a configuration that switches
  // only as a CONFIG word reaches the host
  always_ff @(posedge clk) begin
    cfg_q <= cfg;
    live  <= rst_n;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bus_q.kind <= NET_IDLE;
    else bus_q.kind <= bus_in.kind;
  end

  always_ff @(posedge clk) bus_q.payload <= bus_in.payload;

  // Follow the records as the host sees them
  assign word_q = cpn_net_lbist_t'(bus_q.payload[$bits(cpn_net_lbist_t)-1:0]);
  assign marker_q = cpn_net_marker_t'(bus_q.payload[$bits(cpn_net_marker_t)-1:0]);
  assign abort_q = (bus_q.kind == NET_MARKER) && marker_q.pattern_abort;
  assign took_seed = (bus_q.kind == NET_LBIST) && (word_q.op == LBIST_SEED_MASK) &&
      (word_q.node == NODE_W'(INDEX)) && cfg.active;
  assign took_expect = (bus_q.kind == NET_LBIST) && (word_q.op == LBIST_EXPECT) &&
      (word_q.node == NODE_W'(INDEX)) && (record_state == RECORD_SEED);
  assign run_starts = (bus_q.kind == NET_LBIST) && (word_q.op == LBIST_START) &&
      (record_state == RECORD_ARMED);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_state <= RECORD_NONE;
    end else if (took_seed) begin
      record_state <= RECORD_SEED;
    end else if (took_expect) begin
      record_state <= RECORD_ARMED;
    end else if (abort_q || (bus_q.kind == NET_LBIST &&
                             (word_q.op == LBIST_START || word_q.op == LBIST_CANCEL))) begin
      record_state <= RECORD_NONE;
    end
  end

  // Latch the run's sizes at its start; the configuration holds during a run
  always_ff @(posedge clk) begin
    if (run_starts) begin
      patterns_total <= word_q.word_lo[1:0];
      length <= 3'(cfg.length_minus1) + 3'd1;
      window <= 3'(cfg.capture_minus1) + 3'd1;
      used <= MAX_CHANNELS'((64'd1 << (6'(cfg.channels_minus1) + 6'd1)) - 64'd1) & BUILD_MASK;
      capture_mask <= cfg.capture_ce_mask & BUILD_MASK;
    end
  end

  // Place the port cycle in its period: L shifts, two idle, C captures, two idle
  assign in_shift = (pos < 4'(length));
  assign in_capture = (pos >= 4'(length) + 4'd2) && (pos < 4'(length) + 4'd2 + 4'(window));
  assign period_last = 4'(length) + 4'(window) + 4'd3;
  assign last_shift = in_shift && (pos == 4'(length) - 4'd1) && (phase_count == patterns_total);
  assign window_last = in_capture && (pos == 4'(length) + 4'(window) + 4'd1);

  // An abort seen by the host stops the run one port cycle later, unless that
  // cycle is the last shift
  always_comb begin
    active_next = active;
    pos_next = pos;
    if (active) begin
      if (last_shift || abort_seen) active_next = 1'b0;
      else if (pos == period_last) pos_next = '0;
      else pos_next = pos + 4'd1;
    end else if (pending) begin
      active_next = 1'b1;
      pos_next = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
      active <= 1'b0;
      abort_seen <= 1'b0;
      pos <= '0;
      phase_count <= '0;
    end else begin
      pending <= run_starts;
      active <= active_next;
      abort_seen <= abort_q;
      pos <= pos_next;
      if (pending) phase_count <= '0;
      else if (active && in_shift && pos == 4'(length) - 4'd1) phase_count <= phase_count + 2'd1;
    end
  end

  // Stay quiet after a run until the stream sends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet <= 1'b0;
    end else begin
      if (bus_q.kind == NET_DATA || bus_q.kind == NET_MARKER) quiet <= 1'b0;
      else if (active && !active_next) quiet <= 1'b1;
    end
  end

  // Drive the ports as the run's table gives them, from the first shift to the
  // last, and nothing of the run before or after, in one assertion
  assign run_ports_ok = !active || (scan_shift == in_shift && scan_capture == in_capture &&
      scan_ce == (in_shift ? used : in_capture ? capture_mask : '0));
  assign run_quiet_ok = !(pending || (quiet && !active)) ||
      (!scan_shift && !scan_capture && scan_ce == '0);

  always_comb begin
    if (rst_n) assert (run_ports_ok && run_quiet_ok);
  end

  // Record what the runs reached, for the cover task
  always_ff @(posedge clk) begin
    if (active) ever_active <= 1'b1;
    if (started && !rst_n && ever_active) reset_seen <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_stream <= '1;
    else if (scan_shift && !active) since_stream <= '0;
    else if (since_stream != '1) since_stream <= since_stream + 3'd1;
  end

  always_comb begin
    if (rst_n) begin
      cover (active && last_shift && length == 3'd4 && window == 3'd4);
      cover (active && last_shift && patterns_total == 2'd3 && !abort_seen);
      cover (active && abort_seen && in_capture && !window_last);
      cover (active && pos == '0 && abort_seen);
      cover (ever_active && !active && !pending && scan_shift);
      cover (reset_seen && active && in_shift);
      cover (active && pos == '0 && since_stream <= 3'd4);
    end
  end

endmodule
